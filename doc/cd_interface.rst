CD compensator interface
========================

The CD compensator takes one beat of ``CD_SAMPLES`` samples per polarization
per clock and returns the filtered beat a fixed number of cycles later, in the
form that the equalizer takes at its input, so the two blocks connect port to
port. Its coefficients are written over its own 32-bit APB4 port into a
staging copy and reach the datapath through two banks and a commit, and every
output beat carries the epoch of the set that filtered it. The arithmetic, the
pipeline and the coefficient function are given in the CD compensator
specification. This document covers what is seen at the ports and registers.

Ports
-----

The block has one clock and one synchronous, active-low reset, and APB4 runs on
the same clock. ``CD_SAMPLES`` is 256, or 16 when the design is built with
``NC_LANES=8``. Element ``j`` of a vector port is bits ``[j*9 +: 9]``, and
sample 0 is the earliest.

==================  =====  ======================  ==============================================
port                dir    width                   function
==================  =====  ======================  ==============================================
``i_clk``           in     1                       clock, 480 MHz
``i_rst_n``         in     1                       synchronous reset, active low
``i_psel``          in     1                       APB select
``i_penable``       in     1                       APB enable
``i_pwrite``        in     1                       APB write
``i_paddr``         in     12                      APB byte address
``i_pwdata``        in     32                      APB write data
``i_pstrb``         in     4                       APB write strobes
``i_pprot``         in     3                       APB protection, ignored
``o_pready``        out    1                       APB ready
``o_prdata``        out    32                      APB read data
``o_pslverr``       out    1                       APB error
``i_valid``         in     1                       input beat valid, both polarizations
``i_x_smp_i``       in     ``CD_SAMPLES`` x 9      X in-phase samples, two's complement
``i_x_smp_q``       in     ``CD_SAMPLES`` x 9      X quadrature samples
``i_y_smp_i``       in     ``CD_SAMPLES`` x 9      Y in-phase samples
``i_y_smp_q``       in     ``CD_SAMPLES`` x 9      Y quadrature samples
``o_valid``         out    1                       output beat valid
``o_x_smp_i``       out    ``CD_SAMPLES`` x 9      X filtered in-phase samples
``o_x_smp_q``       out    ``CD_SAMPLES`` x 9      X filtered quadrature samples
``o_y_smp_i``       out    ``CD_SAMPLES`` x 9      Y filtered in-phase samples
``o_y_smp_q``       out    ``CD_SAMPLES`` x 9      Y filtered quadrature samples
``o_epoch``         out    8                       epoch of the set that filtered the beat
==================  =====  ======================  ==============================================

All outputs are registered except ``o_pslverr``, which is decoded in the access
cycle and is low outside an access. The sample outputs and ``o_epoch`` carry no
meaning while ``o_valid`` is low. To feed the equalizer, ``o_valid`` drives its
``i_valid`` and each ``o_*_smp_*`` port drives the ``i_*_smp_*`` port of the
same polarization and component.

Timing
------

A beat is sampled when ``i_valid`` is high at a rising clock edge, and it
enters in the cycle that this edge closes. A beat entering in cycle ``e``
leaves with ``o_valid`` high in cycle ``e + CD_LAT``, 43 cycles at 128 lanes
and 23 at 8 lanes. Every input beat gives exactly one output beat, in order,
whatever the gaps. The input has no ready signal and the output has no
backpressure, so the receiver must take every beat when it is presented.

The frame of a beat needs only the beat before it, so no beat waits for a later
one. The last beat before a gap, or the last beat of a stream that stops,
leaves ``CD_LAT`` cycles after its entry even if no further beat comes. The
output does not depend on where the gaps fall, so one stream under two gap
patterns gives the same output beats.

Reset
-----

While ``i_rst_n`` is low at a clock edge, the block ignores ``i_valid`` and
every APB transfer. Reset clears every valid bit of the pipeline, both sample
histories, the tags in flight, the counters, the sticky flags and
STATUS.HOLDING. It loads the staging copy and both banks with the pure delay,
makes bank 0 active and sets the epoch to 0. A beat that has entered but has
not been presented at the output by the first clock edge with ``i_rst_n`` low
is dropped and never leaves. Datapath registers
behind a valid bit are not reset.

The first cycle after reset is the cycle that follows the last clock edge at
which ``i_rst_n`` is low. A beat with ``i_valid`` high in that cycle is
accepted. It carries bank 0 and epoch 0, its history is zero, and it leaves
``CD_LAT`` cycles later. ``o_pready`` is low from the first clock edge with
``i_rst_n`` low to the end of the first cycle after reset, and high at all
other times. A transfer whose setup phase falls in reset or in the first cycle
after reset completes in the first cycle with ``o_pready`` high, and acts once,
in that cycle.

``o_pready`` is registered, so an access phase in the cycle in which
``i_rst_n`` first goes low completes with the ``o_pslverr`` and read data of a
normal access. Its write has no effect, because reset takes precedence at the
closing edge.

APB port
--------

The port is an APB4 slave with zero wait states outside the first cycle after
reset. The access cycle of a transfer is the cycle in which ``i_psel``,
``i_penable`` and ``o_pready`` are high. Writes take effect at the end of the
access cycle. A read returns the value that the register holds in the cycle
before the access cycle, which is the setup cycle except after reset.
``i_pstrb`` selects the bytes that a write changes, and a byte whose strobe is
low keeps its value. This holds for the write-only and write-one-to-clear
registers too, so a write to CTRL or COMMIT with ``i_pstrb[0]`` low does
nothing, and an ERRORS bit is cleared only with the strobe of its byte. Unused
bits read as 0 and ignore writes. ``i_pprot`` is not checked.

=================================================  ================================================
transfer                                           result
=================================================  ================================================
read or write of an unmapped address               error, no effect
address with ``i_paddr[1:0]`` not zero             error, no effect
write to a read-only register, with any strobes    error, no effect
write to COMMIT that requests a refused commit     error, sets ERRORS.REFUSED, REFUSE_COUNT + 1
read of a write-only register                      no error, reads 0
=================================================  ================================================

A transfer that ends with an error has no effect other than those listed, and a
read that ends with an error returns 0.

Register map
------------

Offsets are in bytes from the base of the block. Access types are RO (read
only), RW (read and write), WO (write only, reads 0) and W1C (write 1 to
clear).

=============  ======================  ======  =================  ============================================
offset         name                    access  reset              content
=============  ======================  ======  =================  ============================================
0x000          ID                      RO      0x4E434344         block identifier, "NCCD"
0x004          VERSION                 RO      0x00010000         register map version
0x008          CTRL                    WO      0                  counter and flag clear
0x010          COMMIT                  WO      0                  commit request
0x020          STATUS                  RO      0x00000000         active bank, hold, epoch
0x024          ERRORS                  W1C     0x00000000         sticky flags
0x030          BEAT_COUNT              RO      0                  accepted input beats
0x040          COMMIT_COUNT            RO      0                  accepted commits
0x044          REFUSE_COUNT            RO      0                  refused commits
0x050          SAT_COUNT_FWD_X         RO      0                  X beats saturated in the forward transform
0x054          SAT_COUNT_MUL_X         RO      0                  X beats saturated in the multiply
0x058          SAT_COUNT_INV_X         RO      0                  X beats saturated in the inverse transform
0x05C          SAT_COUNT_OUT_X         RO      0                  X beats saturated at the output
0x060          SAT_COUNT_FWD_Y         RO      0                  Y beats saturated in the forward transform
0x064          SAT_COUNT_MUL_Y         RO      0                  Y beats saturated in the multiply
0x068          SAT_COUNT_INV_Y         RO      0                  Y beats saturated in the inverse transform
0x06C          SAT_COUNT_OUT_Y         RO      0                  Y beats saturated at the output
0x800+4k       COEF[k]                 RW      see below          staging coefficient ``k``, k = 0..511
=============  ======================  ======  =================  ============================================

Every other address of the 4 KiB window is unmapped. At 8 lanes there are 32
coefficients, and COEF ends at 0x87C. The saturation counter of polarization
``pol`` (0 for X, 1 for Y) and place ``place`` (0 FWD, 1 MUL, 2 INV, 3 OUT) is
at ``0x050 + 16*pol + 4*place``. The C header ``sw/nc_cd_regs.h`` gives every
offset and field as ``NC_CD_<REG>_OFFSET``, ``NC_CD_<REG>_<FIELD>_SHIFT`` and
``NC_CD_<REG>_<FIELD>_MASK``, with ``NC_CD_COEF_OFFSET(k)`` for the
coefficients.

Fields
~~~~~~

=============  =====  ============  ==========================================================
register       bits   field         meaning
=============  =====  ============  ==========================================================
CTRL           0      CLEAR         1 clears every counter and every sticky flag
COMMIT         0      GO            1 requests a commit
STATUS         0      ACTIVE_BANK   bank of beats entering now
STATUS         1      HOLDING       the previous bank is still in use, a commit is refused
STATUS         15:8   EPOCH         epoch of beats entering now
ERRORS         0      REFUSED       a commit was refused
ERRORS         4      FWD_SAT_X     an X beat saturated in the forward transform
ERRORS         5      MUL_SAT_X     an X beat saturated in the multiply
ERRORS         6      INV_SAT_X     an X beat saturated in the inverse transform
ERRORS         7      OUT_SAT_X     an X output sample saturated
ERRORS         8      FWD_SAT_Y     a Y beat saturated in the forward transform
ERRORS         9      MUL_SAT_Y     a Y beat saturated in the multiply
ERRORS         10     INV_SAT_Y     a Y beat saturated in the inverse transform
ERRORS         11     OUT_SAT_Y     a Y output sample saturated
COEF[k]        9:0    I             real part of coefficient ``k``, two's complement
COEF[k]        25:16  Q             imaginary part of coefficient ``k``, two's complement
=============  =====  ============  ==========================================================

A write of 0 to CTRL.CLEAR or COMMIT.GO does nothing. The coefficient fields
have 8 fractional bits, so unity is 256, and they read back as written, without
sign extension. Byte 1 of COEF[k] holds bits 9:8 of I and byte 3 bits 9:8 of
Q. COEF[k] resets to the pure delay ``256*(-j)^k``, which is 0x00000100,
0x03000000, 0x00000300 and 0x01000000 for ``k mod 4`` = 0, 1, 2 and 3. The
banks cannot be read over APB, and the datapath never reads the staging copy,
so a value takes effect only through a commit.

Counters and flags
~~~~~~~~~~~~~~~~~~

The counters are 32 bits and wrap without a flag.

================  ==========================================  ========================================
counter           increment                                   at the end of cycle
================  ==========================================  ========================================
BEAT_COUNT        1 for every accepted input beat             the entry cycle of the beat
COMMIT_COUNT      1 for every accepted commit                 its access cycle
REFUSE_COUNT      1 for every refused commit                  its access cycle
SAT_COUNT_*       1 for every beat of the polarization with   ``o + 1``, for a beat leaving in cycle
                  a saturation event at the place             ``o``
================  ==========================================  ========================================

ERRORS.REFUSED is set with REFUSE_COUNT, and each saturation flag with its
counter. CTRL.CLEAR acts at the end of its access cycle, and every increment
and flag set due at the end of that cycle is lost, BEAT_COUNT and the
saturation counts included.

Commits
-------

A write of 1 to COMMIT.GO is a commit, decided in its access cycle ``W``. It is
accepted when STATUS.HOLDING is low in cycle ``W``. At the end of ``W`` an
accepted commit copies the staging copy into the idle bank, makes that bank
active and advances the epoch by 1, modulo 256, and COMMIT_COUNT counts it.
STATUS shows the new bank and epoch from cycle ``W + 1``.

The commit applies first to the first beat that enters in cycle ``W + 1`` or
later, which is the first beat after the gap when ``W`` falls in one. A beat
entering in cycle ``W`` and every earlier beat keep the old bank and epoch up
to the output. The old bank is read for the last time in cycle
``W + CD_HOLD``, by the beat of cycle ``W`` if there is one, and it keeps its
values until the next accepted commit writes it. ``CD_HOLD`` is 20 at 128 lanes
and 10 at 8 lanes.

STATUS.HOLDING is high from cycle ``W + 1`` to cycle ``W + CD_HOLD - 1``. A
commit whose access cycle falls in that interval is refused. It ends with
``o_pslverr``, sets ERRORS.REFUSED, adds 1 to REFUSE_COUNT and changes nothing
else, and the hold of the accepted commit runs on unchanged. The staging copy
can be written at any time and reaches a bank only with the next accepted
commit.

Requests that meet
------------------

Only one APB transfer is in progress at a time, and two access cycles are at
least two cycles apart, so a commit never meets another register write in one
cycle. The outcome of every other meeting is given below.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - events
     - outcome
   * - commit in a valid gap
     - accepted unless HOLDING is high, and applied from the first beat after
       the gap
   * - commit inside the hold of the previous commit
     - refused, with no effect on the banks, the epoch or the hold
   * - commit in access cycle ``W + CD_HOLD``, the first after the hold
     - accepted. The last beat of the old bank reads it in the same cycle and
       gets the values before the write.
   * - commit set up in the first cycle after reset
     - accepted in the next cycle, its access cycle. Beats entering up to that
       cycle carry bank 0 and epoch 0, and later beats bank 1 and epoch 1.
   * - commit set up in the last cycle of reset, ``i_penable`` high in the
       first cycle after it
     - ``o_pready`` is low, so the transfer takes one wait state and the
       commit is accepted in the next cycle, its access cycle
   * - staging write right after a commit (access cycle ``W + 2``) or inside
       the hold
     - accepted, and changes only the staging copy. The bank loaded at the end
       of ``W`` keeps its values.
   * - beat entering in the access cycle of a commit
     - carries the old bank and epoch, and the next beat the new ones
   * - CTRL.CLEAR in the cycle at whose end an event is counted (a beat
       entering, a saturation event)
     - the clear wins, and the event is lost from its counter and its flag
   * - an event and a write of 1 to its ERRORS bit in one cycle
     - the flag stays set, and the counter counts the event
   * - read of STATUS or a counter in a cycle in which it changes
     - the value of the setup cycle is returned
   * - reset during the hold
     - HOLDING clears, both banks return to the pure delay, and a commit after
       reset is accepted
