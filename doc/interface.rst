Neath-CPR interface
===================

Neath-CPR takes one beat of ``LANES`` symbols per polarization per clock and
returns each beat, derotated and decided, a fixed number of cycles later. It is
configured over a 32-bit APB4 port. Every datapath setting has a staging copy,
which software writes, and two banks, which the datapath reads. A commit copies
the staging registers into the idle bank and switches both polarizations to it
at one beat index, under a new epoch number that every output beat carries.

The arithmetic of the datapath is in the specification. This document covers
what is seen at the ports and registers of Neath-CPR. The equalizer, a block
of its own, has its ports and registers in ``equalizer_interface.rst``.

Ports
-----

The block has one clock and one synchronous, active-low reset. APB4 runs on the
same clock. ``LANES`` is 128, or 8 when the design is built with
``NC_LANES=8``. Lane ``j`` of a lane vector is bits ``[j*W +: W]``, where ``W``
is the width of one lane.

==================  =====  ==================  ===============================================
port                dir    width               function
==================  =====  ==================  ===============================================
``i_clk``           in     1                   clock, 480 MHz
``i_rst_n``         in     1                   synchronous reset, active low
``i_psel``          in     1                   APB select
``i_penable``       in     1                   APB enable
``i_pwrite``        in     1                   APB write
``i_paddr``         in     12                  APB byte address
``i_pwdata``        in     32                  APB write data
``i_pstrb``         in     4                   APB write strobes
``i_pprot``         in     3                   APB protection, ignored
``o_pready``        out    1                   APB ready
``o_prdata``        out    32                  APB read data
``o_pslverr``       out    1                   APB error
``i_x_valid``       in     1                   X beat valid
``i_x_sym_i``       in     ``LANES`` x 9       X in-phase samples, two's complement
``i_x_sym_q``       in     ``LANES`` x 9       X quadrature samples, two's complement
``o_x_valid``       out    1                   X output beat valid
``o_x_sym_i``       out    ``LANES`` x 9       X derotated in-phase samples
``o_x_sym_q``       out    ``LANES`` x 9       X derotated quadrature samples
``o_x_dec``         out    ``LANES`` x 8       X decisions after differential decoding
``o_x_phase``       out    ``LANES`` x 12      X total phase estimate per symbol
``o_x_epoch``       out    8                   epoch of the X output beat
==================  =====  ==================  ===============================================

The Y polarization has the same ports with ``y`` in place of ``x``. All
outputs are registered except ``o_pslverr``, which is decoded from the APB
inputs in the access cycle and is low outside an access. The input has no
ready signal, and the outputs have no backpressure.

A beat is sampled when its valid is high at a rising clock edge. At 100% valid
a beat leaves ``LATENCY`` cycles after it is sampled, 44 cycles at 128 lanes
and 45 at 8 lanes. With gaps in the input the latency grows as the
specification describes under "Latency and flow". The two polarizations are
independent, and a cycle in which only one valid is high is legal.

Beat indices
------------

Beats of each polarization are numbered from 0 after reset, counting valid
beats only. The beat count of a polarization in a cycle is the number of its
beats sampled at earlier edges since reset, so a beat sampled at the end of
cycle ``c`` has the index equal to the beat count of cycle ``c``. Beat counts
and indices are 32 bits and wrap. A distance ``S - C`` between two of them is
read as a signed 32-bit number.

APB port
--------

The port is an APB4 slave with zero wait states. ``o_pready`` is low during
reset and in the first cycle after it, and high at all other times. While
``i_rst_n`` is low at a clock edge, the block ignores every APB transfer. A
transfer whose setup phase falls in reset or in the first cycle after reset
completes in the first cycle with ``o_pready`` high, and acts once, in that
cycle. An access phase in the cycle in which ``i_rst_n`` first goes low
completes with the ``o_pslverr`` and read data of a normal access, and its
write has no effect (see Reset).

Writes take effect at the end of the access cycle. A read returns the value
that the register holds in the cycle before its access cycle, which is the
setup cycle except after reset. Unused bits read as
0 and ignore writes. ``i_pstrb`` selects the bytes that a write changes, and a
byte whose strobe is low keeps its value. This holds for the write-only and
write-one-to-clear registers too, so a write to CTRL, COMMIT or ERRORS with
``i_pstrb[0]`` low does nothing. ``i_pprot`` is not checked.

``o_pslverr`` is asserted in the access cycle in the cases below. A transfer
that ends with an error has no effect other than those listed, and a read that
ends with an error returns 0.

=================================================  ================================================
transfer                                           result
=================================================  ================================================
read or write of an unmapped address               error, no effect
address with ``i_paddr[1:0]`` not zero             error, no effect (it is unmapped)
write to a read-only register                      error, no effect, also with all strobes low
write to COMMIT that requests a refused commit     error, recorded as described under Commits
read of a write-only register                      no error, reads 0
write to a read-write register with strobes low    no error, no change
=================================================  ================================================

Register map
------------

Offsets are in bytes from the base of the block. Access types are RO (read
only), RW (read and write), WO (write only, reads 0) and W1C (write 1 to
clear).

==========  ======================  ======  ============  ==========================================
offset      name                    access  reset         content
==========  ======================  ======  ============  ==========================================
0x000       ID                      RO      0x4E435052    block identifier
0x004       VERSION                 RO      0x00010000    register map version
0x008       CTRL                    WO      0             counter clear
0x010       COMMIT                  WO      0             commit request
0x014       COMMIT_TARGET           RW      0x00000000    target beat index ``S``
0x020       STATUS                  RO      0x00000000    active bank and epoch, commit state
0x024       ERRORS                  W1C     0x00000000    sticky error flags
0x030       BEAT_COUNT_X            RO      0x00000000    beat count of X
0x034       BEAT_COUNT_Y            RO      0x00000000    beat count of Y
0x038       SLIP_COUNT_X            RO      0x00000000    slip events of X
0x03C       SLIP_COUNT_Y            RO      0x00000000    slip events of Y
0x040       REFUSE_COUNT            RO      0x00000000    refused commit requests
0x044       MISMATCH_COUNT          RO      0x00000000    cycles with differing input valids
0x048       FREQ_X                  RO      0x00000000    tracker frequency ``F`` of X
0x04C       FREQ_Y                  RO      0x00000000    tracker frequency ``F`` of Y
0x100       CFG                     RW      0x08040501    format, metric, window, shift, slip limit
0x104       SLICER                  RW      0x00000060    slicer level spacing
0x108       FOT                     RW      0x00001101    frequency tracker controls
0x140+4i    THR[i], i = 0..30       RW      see below     ring thresholds
0x1C0+4i    RADIUS[i], i = 0..31    RW      see below     ring radii
0x240+4i    PWL_BP[i], i = 0..7     RW      ``i*2^17``    weight breakpoints
0x260+4i    PWL_SLOPE[i], i = 0..7  RW      10107         weight slopes
0x280+4i    PWL_ICPT[i], i = 0..7   RW      see below     weight intercepts
==========  ======================  ======  ============  ==========================================

Every other address of the 4 KiB window is unmapped, including 0x00C, 0x018,
0x01C, 0x028, 0x02C, 0x1BC and everything from 0x2A0 up. The reset values of
the staging registers are those of the reset bank in the specification. THR[0]
and THR[1] reset to 181 and 293 and the other thresholds to 1023, RADIUS[0],
RADIUS[1] and RADIUS[2] to 112, 250 and 335 and the other radii to 0, and
PWL_ICPT[i] to ``(10107*i + 4) >> 3``. The C header ``sw/nc_regs.h`` gives
every offset and field as ``NC_<REG>_OFFSET``, ``NC_<REG>_<FIELD>_SHIFT`` and
``NC_<REG>_<FIELD>_MASK``, with ``NC_THR_OFFSET(i)`` and the like for the
arrays.

Control and status fields
~~~~~~~~~~~~~~~~~~~~~~~~~

=============  =====  ============  ==========================================================
register       bits   field         meaning
=============  =====  ============  ==========================================================
CTRL           0      CLEAR         1 clears SLIP_COUNT_X/Y, REFUSE_COUNT and MISMATCH_COUNT
COMMIT         0      GO            1 requests a commit
COMMIT         1      IMMEDIATE     1 selects the immediate form, 0 the target form
COMMIT_TARGET  31:0   BEAT          beat index ``S`` of a target commit
STATUS         0      ACTIVE_BANK   bank that both polarizations use
STATUS         15:8   ACTIVE_EPOCH  epoch that both polarizations use
STATUS         16     PENDING       a commit is accepted and has not switched in both
STATUS         17     DRAINING      beats of the previous bank are still in flight
ERRORS         0      BUSY          a commit request was refused as busy
ERRORS         1      LATE          a target commit request was refused as late
ERRORS         2      MISMATCH      the input valids differed in some cycle
=============  =====  ============  ==========================================================

A write of 0 to CTRL.CLEAR or COMMIT.GO does nothing. The beat counts are not
cleared by CTRL, because they define the beat indices. The counters are 32 bits
and wrap without a flag. FREQ_X and FREQ_Y hold the 24-bit frequency ``F`` of
the latest beat of the tracker, sign-extended to 32 bits, in 2^24 counts per
turn. FREQ shows ``F[t]`` from the ninth cycle after beat ``t`` is sampled at the
input. SLIP_COUNT includes the slip events of beat ``t`` eight cycles before
that beat is presented at the output. PRDATA carries no meaning outside the
access phase of a read.

Staging fields
~~~~~~~~~~~~~~

=============  =====  ============  ==========================================================
register       bits   field         meaning
=============  =====  ============  ==========================================================
CFG            1:0    FORMAT        0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
CFG            4      METRIC        0 Euclidean, 1 pMAP
CFG            11:8   WIN_N         window half-length ``N``, 0 to 15
CFG            18:16  METRIC_SHIFT  scale of the metric, a right shift of its radial and angular terms
CFG            28:24  SLIP_THR      slip threshold in test-phase steps
SLICER         9:0    LEVEL         slicer level spacing ``D``, input units
FOT            0      EN            tracker enable
FOT            1      HOLD          tracker hold
FOT            2      CLEAR         holds ``F`` and ``I`` at zero for every beat of the bank
FOT            10:8   KP            proportional gain setting
FOT            14:12  KI            integral gain setting
THR[i]         9:0    VALUE         ring threshold, magnitude units
RADIUS[i]      9:0    VALUE         ring radius, magnitude units
PWL_BP[i]      19:0   VALUE         breakpoint of weight segment ``i``
PWL_SLOPE[i]   15:0   VALUE         slope of weight segment ``i``, two's complement
PWL_ICPT[i]    13:0   VALUE         intercept of weight segment ``i``
=============  =====  ============  ==========================================================

Magnitude units include the CORDIC gain. The use of each field in the datapath,
and the gain settings that keep the tracker stable, are given in the
specification. The staging registers are plain storage that the datapath never
reads, so a value takes effect only through a commit.

Banks and epochs
----------------

The two banks hold the same fields as the staging registers and cannot be read
over APB. Reset loads the staging registers and both banks with the reset bank,
makes bank 0 active and sets the epoch to 0.

The block tags every input beat with its bank select, its epoch and a
first-beat flag, and every unit reads its settings from the bank that the tag
names. The first beat of each polarization after reset and the first beat of
each new epoch carry the flag. ``o_x_epoch`` and ``o_y_epoch`` show the epoch
of every output beat.

Commits
-------

A write to COMMIT with GO set requests a commit. The request is decided in its
access cycle ``a`` from the state of the block at the start of that cycle.

The block is busy while a commit is pending (STATUS.PENDING) or while beats of
the previous bank are still in flight (STATUS.DRAINING). A request while the
block is busy is refused. A target request is also refused as late when
``S - C`` is less than ``COMMIT_LEAD`` (4) for the beat count ``C`` of either
polarization in cycle ``a``, with ``S`` the value of COMMIT_TARGET and the
distance read as signed. ``S`` can therefore lie up to 2^31 - 1 beats ahead.

A refused request asserts ``o_pslverr``, sets ERRORS.BUSY if the block was busy
and ERRORS.LATE if the request was late (both if both hold), and adds 1 to
REFUSE_COUNT. It has no other effect, and a pending commit goes on unchanged.
An immediate request is never late.

An accepted request copies the staging registers into the idle bank at the end
of cycle ``a`` and sets STATUS.PENDING. The new epoch is the active epoch plus
1, modulo 256. The switch beat ``S`` is fixed as follows.

==========  ==================================================================================
form        switch beat ``S``
==========  ==================================================================================
target      the value of COMMIT_TARGET in cycle ``a``
immediate   the larger of the two beat counts of cycle ``a + COMMIT_LEAD``, where the count of
            X is taken when ``C_x - C_y``, read as signed, is at least 0
==========  ==================================================================================

Each polarization switches on its own beat ``S``. Its beats before ``S`` carry
the old bank and epoch, and beat ``S`` and every later one carry the new bank
and epoch, with the first-beat flag on beat ``S``. A switch beat that falls in
a valid gap is simply the next valid beat. In the immediate form the
polarization with the larger count switches on its first beat sampled from
cycle ``a + COMMIT_LEAD`` on, so an idle input switches on its next valid beat.
The other polarization switches when its count reaches the same index.

The new bank is stable at the datapath from cycle ``a + 1``, and beat ``S`` is
sampled at the end of cycle ``a + COMMIT_LEAD`` at the earliest, so the bank
is stable for at least ``COMMIT_LEAD - 1`` cycles before its first beat enters.

When both polarizations have switched, STATUS.PENDING clears and
STATUS.ACTIVE_BANK and STATUS.ACTIVE_EPOCH take the new values, from the cycle
after the later switch beat is sampled. Until then STATUS shows the old bank
and epoch, even if one polarization has already switched.

The previous bank stays in use while any beat of it is in flight. A beat is in
flight from the edge at which it is sampled until the cycle in which it is
presented at the output. STATUS.DRAINING is set while PENDING is clear and a
beat of the previous bank is in flight in either polarization. It clears, and
commits are accepted again, from the cycle in which the last such beat is
presented at ``o_x_valid`` or ``o_y_valid``. Because the window holds the last
beats of a stream until more valid beats arrive, a stream that stops right
after a switch keeps the block busy until the input resumes or the block is
reset. An immediate commit while one polarization receives no beats stays
pending in the same way.

A typical sequence writes the staging registers, writes COMMIT_TARGET with a
beat index far enough ahead (or uses the immediate form), writes COMMIT with GO
set, and polls STATUS until PENDING and DRAINING are clear before the next
commit.

Counters and flags
------------------

===============  =================================================================
counter          increment
===============  =================================================================
BEAT_COUNT_X/Y   1 for every sampled beat of the polarization
SLIP_COUNT_X/Y   the number of slip events of every beat leaving the unwrapper
REFUSE_COUNT     1 for every refused commit request, busy or late
MISMATCH_COUNT   1 for every cycle in which ``i_x_valid`` and ``i_y_valid`` differ
===============  =================================================================

ERRORS.MISMATCH is set in every cycle in which the valids differ. Each
polarization still takes beats on its own valid.

Requests that meet
------------------

The outcome of every pair of events that can reach the same register or state
in one cycle, or overlap in time, is given below. Only one APB transfer is in
progress at a time, so two APB writes never meet in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - events
     - outcome
   * - staging write while a commit is pending or draining
     - accepted, the loaded bank is unchanged, and the value goes into the next
       commit
   * - COMMIT_TARGET write while a commit is pending
     - accepted, the pending ``S`` is unchanged
   * - commit request while pending or draining
     - refused as busy
   * - commit request in the access cycle in which the later polarization
       takes its switch beat
     - refused as busy, because PENDING is still set at the start of the cycle
   * - commit request in the cycle in which the last beat of the previous bank
       is presented at the output
     - accepted if nothing else refuses it, because DRAINING is already clear
   * - commit request and a beat sampled in the same cycle
     - the beat has the index ``C`` of that cycle and the old bank, and
       ``S = C + 4`` is the nearest target that is accepted
   * - request that is both busy and late
     - both ERRORS bits are set and REFUSE_COUNT grows by 1
   * - CTRL.CLEAR and a slip or mismatch increment in one cycle
     - the clear wins and the increment is lost
   * - ERRORS write of 1 and a new mismatch in one cycle
     - the flag stays set
   * - read of a counter or STATUS in a cycle in which it changes
     - the value of the setup cycle is returned
   * - the polarizations reach ``S`` in different cycles
     - each switches on its own beat ``S``
   * - a beat of one bank enters while another beat of it leaves
     - both are counted, and the in-flight count is unchanged
   * - two staging writes to one register
     - the later write wins, byte by byte as the strobes select
   * - an APB transfer held through reset
     - the transfer completes in the first cycle with ``o_pready`` high and
       acts once, in that cycle (see APB port)
   * - reset and a commit in any state
     - the commit is discarded as described under Reset

Reset
-----

Reset clears the beat counts, the counters, the error flags, the commit state
and the beat tags, loads the reset bank into the staging registers and both
banks, and sets COMMIT_TARGET, the active bank and the epoch to 0. Input beats
are ignored during reset. The first beat sampled after reset has index 0 and
carries the first-beat flag, and the first APB transfer after reset is served
normally.

Reset discards a commit in every state: accepted with its ``COMMIT_LEAD``
cycles not yet passed, pending or draining. Its beats in flight are dropped
with the rest of the pipeline, and a pending commit never switches after
reset, even when the new beat counts reach its ``S``. Beats after reset carry
bank 0 and epoch 0 up to the switch beat of the next accepted commit, which
loads bank 1 under epoch 1. The block is not busy after reset, so a commit
request set up in the first cycle after reset is accepted unless it is late.

The cycle in which ``i_rst_n`` first goes low still shows the registered
``o_pready``, so an access whose access phase falls in that cycle completes
with the ``o_pslverr`` and read data of a normal access. Its write would take
effect at the same edge as the reset, and reset takes precedence. A commit
request accepted in that cycle therefore loads no bank and starts no epoch.
