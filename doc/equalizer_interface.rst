Equalizer interface
===================

The equalizer takes one beat of ``SAMPLES`` samples per polarization per clock
and returns a beat of ``LANES`` symbols per polarization a fixed number of
cycles later, in the form that Neath-CPR takes at its input. It is configured
over its own 32-bit APB4 port. The arithmetic, the timing of updates and the
meaning of every setting are in ``equalizer_specification.rst``. This document
covers what is seen at the ports and registers.

Ports
-----

The block has one clock and one synchronous, active-low reset, and APB4 runs on
the same clock. ``LANES`` is 128, or 8 when the design is built with
``NC_LANES=8``, and ``SAMPLES`` is ``2*LANES``. Element ``j`` of a vector port
is bits ``[j*9 +: 9]``.

==================  =====  ===================  ==============================================
port                dir    width                function
==================  =====  ===================  ==============================================
``i_clk``           in     1                    clock, 480 MHz
``i_rst_n``         in     1                    synchronous reset, active low
``i_psel``          in     1                    APB select
``i_penable``       in     1                    APB enable
``i_pwrite``        in     1                    APB write
``i_paddr``         in     12                   APB byte address
``i_pwdata``        in     32                   APB write data
``i_pstrb``         in     4                    APB write strobes
``i_pprot``         in     3                    APB protection, ignored
``o_pready``        out    1                    APB ready
``o_prdata``        out    32                   APB read data
``o_pslverr``       out    1                    APB error
``i_valid``         in     1                    input beat valid, both polarizations
``i_x_smp_i``       in     ``SAMPLES`` x 9      X in-phase samples, two's complement
``i_x_smp_q``       in     ``SAMPLES`` x 9      X quadrature samples
``i_y_smp_i``       in     ``SAMPLES`` x 9      Y in-phase samples
``i_y_smp_q``       in     ``SAMPLES`` x 9      Y quadrature samples
``o_valid``         out    1                    output beat valid
``o_x_sym_i``       out    ``LANES`` x 9        X equalized in-phase symbols
``o_x_sym_q``       out    ``LANES`` x 9        X equalized quadrature symbols
``o_y_sym_i``       out    ``LANES`` x 9        Y equalized in-phase symbols
``o_y_sym_q``       out    ``LANES`` x 9        Y equalized quadrature symbols
==================  =====  ===================  ==============================================

A beat is sampled when ``i_valid`` is high at a rising clock edge, and leaves
with ``o_valid`` high exactly ``LATENCY`` (8) cycles later. The symbol outputs
carry no meaning while ``o_valid`` is low. All outputs are registered except
``o_pslverr``, which is decoded in the access cycle and is low outside an
access. The input has no ready signal and the output has no backpressure: a
beat is delivered when it is ready, and the receiver must take it. To feed
Neath-CPR, ``o_valid`` drives both of its input valids.

Reset
-----

While ``i_rst_n`` is low at a clock edge, the block ignores ``i_valid`` and
every APB transfer. The reset clears every valid bit of the pipeline, the
sample history, the delay line pointers, the updates in flight, the bank tags,
both frequency estimates and their averaging registers, the error power
monitors, the counters and the sticky flags. It sets every tap accumulator to
the centre spike, the staged taps and the snapshot to zero, and the staging
copy and both banks to their defaults, and makes bank 0 active. A beat that
entered before the reset never leaves the block.

The first cycle after reset is the cycle that follows the last clock edge at
which ``i_rst_n`` is low. A beat with ``i_valid`` high in that cycle is sampled
at its closing edge, accepted, and leaves ``LATENCY`` cycles later with the
centre spike applied. ``o_pready`` is low during reset and in the
first cycle after it, and high at all other times. A transfer whose setup
phase falls in reset or in the first cycle after reset completes in the first
cycle with ``o_pready`` high, and acts once, in that cycle. A commit or tap
command in that access is accepted.

APB port
--------

The port is an APB4 slave with zero wait states outside the cycle after reset.
Writes take effect at the end of the access cycle, except where this document
says otherwise, and a read returns the value that the register holds in the
cycle before its access cycle, which is the setup cycle except after reset.
``i_pstrb`` selects the bytes that
a write changes, and a byte whose strobe is low keeps its value. This holds for
the write-only and write-one-to-clear registers too, so a write to CTRL, COMMIT,
TAP_CMD or ERRORS with ``i_pstrb[0]`` low does nothing. Unused bits read as 0.
``i_pprot`` is not checked.

=================================================  ================================================
transfer                                           result
=================================================  ================================================
read or write of an unmapped address               error, no effect
address with ``i_paddr[1:0]`` not zero             error, no effect
write to a read-only register                      error, no effect
write of MODE with ``MODE`` = 3                    error, no effect
write of TAP_CMD with ``CMD`` from 5 to 7          error, no effect
write to COMMIT that requests a refused commit     error, recorded as under Commits
read of a write-only register                      no error, reads 0
=================================================  ================================================

A transfer that ends with an error has no effect other than those listed, and a
read that ends with an error returns 0.

Register map
------------

Offsets are in bytes from the base of the block. Access types are RO, RW, WO
(write only, reads 0) and W1C (write 1 to clear).

================  ===================  ======  ============  ============================================
offset            name                 access  reset         content
================  ===================  ======  ============  ============================================
0x000             ID                   RO      0x4E434551    block identifier
0x004             VERSION              RO      0x00010000    register map version
0x008             CTRL                 WO      0             counter clear
0x010             COMMIT               WO      0             commit request
0x014             TAP_CMD              WO      0             tap command
0x020             STATUS               RO      0x00000000    active bank, hold, loss of signal
0x024             ERRORS               W1C     0x00000000    sticky flags
0x030             BEAT_COUNT           RO      0             input beats
0x034             SAT_COUNT_X          RO      0             saturated X output symbols
0x038             SAT_COUNT_Y          RO      0             saturated Y output symbols
0x03C             ACC_SAT_COUNT        RO      0             updates with an accumulator saturation
0x040             COMMIT_COUNT         RO      0             accepted commits
0x044             REFUSE_COUNT         RO      0             refused commits
0x048             EPM_X                RO      0             error power monitor of X
0x04C             EPM_Y                RO      0             error power monitor of Y
0x050             FREQ_X               RW      0             frequency estimate ``F`` of X
0x054             FREQ_Y               RW      0             frequency estimate ``F`` of Y
0x100             MODE                 RW      0x00050010    mode, format, freeze, carrier window
0x104             GRID                 RW      0x00000030    grid step ``G``
0x108             R2                   RW      0x000076CD    CMA radius squared
0x10C             MU                   RW      0x00080606    step-size shifts and leak
0x110             ERRSH                RW      0x00000C0C    error shifts
0x114             FREQ_CTRL            RW      0x00000058    frequency averaging, scaling and hold
0x118             LOS_THR              RW      0x00000400    loss-of-signal threshold
0x200+4i          TAP_STAGE[i]         RW      0             staged tap component ``i``, i = 0..119
0x400+4i          TAP_SNAP[i]          RO      0             snapshot of component ``i``, i = 0..119
================  ===================  ======  ============  ============================================

Every other address of the 4 KiB window is unmapped. Component ``i`` of the
tap arrays is the real part (even ``i``) or imaginary part (odd ``i``) of tap
``n`` of filter ``f``, with ``i = 2*(15*f + n) + part`` and ``f`` = 0 for
``xx``, 1 for ``xy``, 2 for ``yx`` and 3 for ``yy``. A tap index outside the
four filters therefore falls on an unmapped address. The C header
``sw/nc_eq_regs.h`` gives every offset and field as ``NC_EQ_<REG>_OFFSET``,
``NC_EQ_<REG>_<FIELD>_SHIFT`` and ``NC_EQ_<REG>_<FIELD>_MASK``.

Fields
~~~~~~

=============  =====  ============  ==========================================================
register       bits   field         meaning
=============  =====  ============  ==========================================================
CTRL           0      CLEAR         1 clears every counter and both error power monitors
COMMIT         0      GO            1 requests a commit
TAP_CMD        2:0    CMD           1 load, 2 capture, 3 centre, 4 orthogonal restart
STATUS         0      ACTIVE_BANK   bank of beats entering now
STATUS         1      HOLDING       the previous bank is still in use, a commit is refused
STATUS         4      LOS_X         X input power below the threshold for the latest beat
STATUS         5      LOS_Y         Y input power below the threshold for the latest beat
ERRORS         0      REFUSED       a commit was refused
ERRORS         1      ACC_SAT       an update saturated an accumulator
ERRORS         2      OUT_SAT       an output symbol saturated
FREQ_X/Y       15:0   F             ``F``, two's complement, sign-extended on read
MODE           1:0    MODE          0 CMA, 1 RDE, 2 DD
MODE           5:4    FORMAT        0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
MODE           8      FREEZE        1 stops the tap updates
MODE           18:16  CAR_N         window half-length ``N`` of the carrier search
GRID           7:0    G             grid step in output units
R2             17:0   R2            CMA radius squared
MU             4:0    MU_CMA        step-size shift in CMA
MU             12:8   MU_RDE        step-size shift in RDE
MU             20:16  MU_DD         step-size shift in DD
MU             28:24  LEAK          leak shift, 0 for no leak
ERRSH          4:0    ERRSH_CMA     error shift in CMA
ERRSH          12:8   ERRSH_RDE     error shift in RDE
ERRSH          20:16  ERRSH_DD      error shift in DD
FREQ_CTRL      3:0    FAVG          averaging shift of the frequency estimate
FREQ_CTRL      7:4    ZSH           input scaling shift of the frequency estimate
FREQ_CTRL      8      FHOLD         1 holds ``F`` and its averaging register
LOS_THR        23:0   THR           input power threshold of loss of signal
TAP_STAGE[i]   23:0   VALUE         staged accumulator component, two's complement
TAP_SNAP[i]    23:0   VALUE         captured accumulator component, sign-extended
=============  =====  ============  ==========================================================

A write of 0 to CTRL.CLEAR, COMMIT.GO or TAP_CMD.CMD does nothing. The
counters are 32 bits and wrap. BEAT_COUNT counts every accepted input beat at
the end of its entry cycle. SAT_COUNT_X and SAT_COUNT_Y count the output
symbols of their polarization that have a clamped component. The symbols of a
beat that leaves in cycle ``t`` are counted at the end of cycle ``t + 2``, and
ERRORS.OUT_SAT is set at the end of the same cycle if any of them was clamped.
ACC_SAT_COUNT counts the updates that count as an accumulator saturation. Such
an update of the beat that entered in cycle ``e`` lands at the end of cycle
``e + TAP_WRITE``, and it is counted in ACC_SAT_COUNT and sets ERRORS.ACC_SAT
at the end of cycle ``e + TAP_WRITE + 1``. COMMIT_COUNT and REFUSE_COUNT count
from the end of the access cycle. A clear wins over an event counted at the end
of the same cycle, and an event that sets a sticky flag wins over a write of 1
to ERRORS in the same cycle. CTRL.CLEAR also wins over an EPM update at the end
of its access cycle.
The staged taps and snapshot keep their values across commits.

Commits
-------

A write of 1 to COMMIT.GO is a commit. It copies the staging registers (MODE,
GRID, R2, MU, ERRSH, FREQ_CTRL and LOS_THR) into the idle bank at the end of
its access cycle ``W``, and every beat that enters from cycle ``W + 1`` on uses
the new bank in every step up to its tap update. Beats that entered earlier
finish under the old bank. STATUS.HOLDING is high from cycle ``W + 1`` to
cycle ``W + COMMIT_HOLD - 1`` (``COMMIT_HOLD`` = 46), and a commit whose access
cycle falls in that interval is refused: it ends with PSLVERR, sets
ERRORS.REFUSED, counts in REFUSE_COUNT and changes nothing else. An accepted
commit counts in COMMIT_COUNT. Staging registers may be written at any time and
affect only the next commit. A commit in the access cycle of the first APB
transfer after reset is accepted.

Tap commands
------------

A write of a command to TAP_CMD acts at the end of the cycle after its access
cycle, as the specification describes, and is always accepted. Two transfers
are at least two cycles apart, so a command acts before the next one can be
written. The outcome where requests meet:

=================================================  ================================================
case                                               outcome
=================================================  ================================================
a command in the cycle in which an update lands    a load, centre or orthogonal restart wins and the
                                                   update is discarded; a capture takes the taps
                                                   without that update
a load followed at once by a capture               the snapshot holds the loaded values
a capture followed at once by a load               the snapshot holds the taps before the load
a command after a commit, or a commit after one    independent: the command acts on the taps,
                                                   whatever bank the discarded beats carry
a write to TAP_STAGE after a load                  changes the staged taps only
a read of TAP_SNAP during a capture                the value before the capture if the read's
                                                   setup cycle is the capture's ``X`` or earlier
=================================================  ================================================

A FREQ_X or FREQ_Y write sets ``F`` at the end of the cycle after its access
cycle. A write with both ``i_pstrb[1:0]`` low writes nothing, so an update in
that cycle lands. With one of them low, the byte that is not written takes
its value from ``F`` in the access cycle, and the write wins over an update in
the cycle after it. A commit that changes ``FHOLD`` or ``FAVG`` affects the
frequency estimate through the beats that carry the new bank.
