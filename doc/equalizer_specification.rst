Equalizer specification
=======================

The equalizer is a 2x2 MIMO butterfly of four 15-tap FIR filters at two
samples per symbol. It undoes the polarization rotation and the residual
intersymbol interference ahead of Neath-CPR and hands it 128 symbols per clock
per polarization. The taps adapt blindly with the constant modulus algorithm
(CMA) or the radius-directed equalizer (RDE), or with decision-directed LMS
(DD) once the signal is open, where a small blind phase search supplies the
carrier phase of the decisions. The block has its own top, ``nc_eq_top``, and
its own register port, and it runs without Neath-CPR. Ports and registers are
in ``equalizer_interface.rst``.

This document gives every number and rule that a bit-exact model of the block
needs. All arithmetic is on integers of unlimited width unless a width is
stated. ``>>`` is a shift towards minus infinity, ``mod`` returns a
non-negative result, and the following operators are used throughout.

=====================  =============================================================
operator               value
=====================  =============================================================
``rnd(v, s)``          ``(v + 2^(s-1)) >> s`` for ``s > 0``, and ``v`` for ``s = 0``
``rs(v, s)``           ``sign(v) * rnd(|v|, s)``, rounding half away from zero
``clamp(v, lo, hi)``   ``v`` limited to ``lo .. hi``
``sat(v, w)``          ``clamp(v, -2^(w-1), 2^(w-1) - 1)``
=====================  =============================================================

Parameters
----------

==================  ================  ================================================
name                value             meaning
==================  ================  ================================================
``LANES``           128, or 8         output symbols per beat and polarization
``SAMPLES``         ``2*LANES``       input samples per beat and polarization
``TAPS``            15                taps of each filter, T/2 spaced, centre tap 7
``ADAPT_LANES``     16, or 8          lanes ``A0 .. A1`` that feed the adaptation
``A0``              56, or 0          ``(LANES - ADAPT_LANES)/2``
``S0 .. S1``        49 .. 78, 0 .. 7  search lanes, ``A0 - 7 .. A1 + 7`` clipped to the beat
``C``               64, or 4          centre lane of the frequency derotation, ``LANES/2``
``CAR_PHASES``      32                test phases of the carrier search
==================  ================  ================================================

The values after "or" hold for the 8-lane build (``NC_LANES=8``).

Beats and samples
-----------------

A beat is one cycle with ``i_valid`` high. It holds ``SAMPLES`` samples of
each polarization, sample 0 the earliest. A beat enters in the cycle at whose
closing edge it is sampled. Cycles are counted from any origin, and every rule
below is stated in terms of the entry cycle ``e`` of a beat. The samples of a
polarization form one stream across beats: sample ``-m`` of a beat (``m`` from
1 to 13) is sample ``SAMPLES - m`` of the previous valid beat. After reset the
previous samples are zero. Gaps between beats change nothing in this stream.

Filter
------

Filter ``ab`` maps input polarization ``b`` to output polarization ``a``
(``xx``, ``xy``, ``yx``, ``yy``, numbered 0 to 3). Its tap ``n`` is a complex
10-bit value ``T_ab[n]`` with 8 fractional bits, so the centre spike is 256.
Output lane ``j`` of a beat is

``s_x[j] = sum over n = 0..14 of T_xx[n] * x[2j+1-n] + T_xy[n] * y[2j+1-n]``

and likewise ``s_y`` with ``T_yx`` and ``T_yy``, where each complex product is
exact, ``(tr*sr - ti*si) + j(tr*si + ti*sr)``. Each component of the output is
``clamp(rnd(s, 8), -256, 255)``. A component that is clamped counts as a
saturation of that symbol. The filter output of lane ``j`` is written ``y[j]``
below when the polarization does not matter.

Every tap value is the rounded accumulator ``T = clamp(rnd(h, 14), -512, 511)``
of its tap accumulator ``h``, a 24-bit complex value held within
``-(2^23 - 1) .. 2^23 - 1`` in each component.

Taps read by a beat
~~~~~~~~~~~~~~~~~~~

A beat entering in cycle ``e`` uses the accumulators as they stand at the start
of cycle ``e + TAP_READ``, with ``TAP_READ = -1``, that is after every change
made at the end of cycle ``e - 2`` or earlier. A beat that enters in the first
cycle after reset, or in the cycle after that, uses the centre spike.

Adaptation error
----------------

Errors are formed for the adaptation lanes ``k = A0 .. A1`` of both outputs,
from the filter output ``y[k]`` (9-bit, as it leaves the block) and the bank
of the beat. The mode of the bank selects the form, and every form ends in

``e = sat(rnd(e_raw, ERRSH), 12)`` per component,

with ``ERRSH`` the error shift of the mode (``ERRSH_CMA``, ``ERRSH_RDE`` or
``ERRSH_DD``). Let ``p = yi^2 + yq^2``.

=====  =============================================================================
mode   ``e_raw``
=====  =============================================================================
CMA    ``y * (p - R2)``, with ``R2`` the 18-bit field of the bank
RDE    ``y * (p - q_r * G^2)``, with ring ``r`` as below
DD     ``16*y - dd`` as below, in units of 1/16
=====  =============================================================================

The grid step ``G`` (8 bits, 1 to 255) scales the constellation: its points
are ``((2m+1)*G, (2n+1)*G)`` for the format's levels. A step of 0 is allowed
and collapses every point to zero.

RDE ring
~~~~~~~~

The squared ring radii of a format, in units of ``G^2``, are the distinct
values ``q_0 < q_1 < ...`` of ``(2m+1)^2 + (2n+1)^2`` over its points: {2} for
QPSK, {2, 10, 18} for 16-QAM, nine values for 64-QAM and 32 for 256-QAM
(the table ``RING_Q`` in ``nc_eq_pkg``). With ``R`` rings, the ring of ``p`` is
the number of ``i`` in ``0 .. R-2`` with ``p >= (q_i + q_(i+1))/2 * G^2``.

Frequency derotation
~~~~~~~~~~~~~~~~~~~~

Each polarization has a frequency estimate ``F``, a signed 16-bit value in
units of 2^-18 turn per symbol. The search lanes ``k = S0 .. S1`` are first
derotated by their distance from lane ``C``. The rotation index of lane ``k``
is

``u_k = rnd((k - C) * F, 6) mod 4096``

in units of 1/4096 turn, and the derotated sample, with 2 fractional bits, is

``v_i = rnd(yi*c + yq*s, 9)``, ``v_q = rnd(yq*c - yi*s, 9)``

where ``(c, s) = trig(u_k)``. ``trig(u)`` takes ``q = u >> 10`` and
``t = u mod 1024`` and the quarter-wave tables of ``nc_trig_pkg``
(``Cq[t] = round(2048*cos(2*pi*t/4096))`` and ``Sq[t]`` likewise with sin), and
returns ``(Cq, Sq)``, ``(-Sq, Cq)``, ``(-Cq, -Sq)`` or ``(Sq, -Cq)`` for
``q`` = 0, 1, 2 or 3.

Carrier search
~~~~~~~~~~~~~~

Test phase ``b`` (0 to 31) has the index ``32*b``. For every search lane and
test phase, ``w = rot(v, 32*b)``:

``w_i = rnd(v_i*c + v_q*s, 11)``, ``w_q = rnd(v_q*c - v_i*s, 11)``,
``(c, s) = trig(32*b)``.

Each component of ``w`` (2 fractional bits) is sliced alone. With ``H`` the
levels per sign of the format (1, 2, 4 or 8), the level of a component ``w``
is ``m = number of j in 1 .. H-1 with |w| >= 8*G*j``, its point is
``sgn(w) * (2m+1) * G``, where ``sgn(w)`` is -1 for negative ``w`` and +1
otherwise, and its distance is ``delta = |w| - 4*(2m+1)*G``. The metric of the
lane and phase is

``metric = min((delta_i^2 + delta_q^2) >> 4, 4095)``.

The window sum of adaptation lane ``k`` and phase ``b`` adds the metrics of the
lanes ``k - N .. k + N`` that lie inside ``S0 .. S1``, with ``N`` the 3-bit
``CAR_N`` of the bank. The winning phase ``bw`` of the lane is the smallest
index with the least sum.

Decision and DD error
~~~~~~~~~~~~~~~~~~~~~

The decision ``d`` of adaptation lane ``k`` is the point of ``w`` at phase
``bw`` (both components, in output units). With
``(c, s) = trig((32*bw + u_k) mod 4096)``,

``dd_i = rnd(d_i*c - d_q*s, 7)``, ``dd_q = rnd(d_i*s + d_q*c, 7)``,

so ``dd`` is ``d * exp(j*phi)`` with 4 fractional bits, and
``e_raw = 16*y - dd``.

Frequency estimate
~~~~~~~~~~~~~~~~~~

Each valid beat whose bank has ``FHOLD = 0`` updates the estimate of each
polarization from the filter outputs of its search lanes, before any
derotation. A beat whose bank has ``FHOLD = 1`` changes neither the averaging
register nor ``F``. For ``k = S0+1 .. S1``:

==========  ================================================================
step        value per component
==========  ================================================================
``z``       ``y[k] * conj(y[k-1])``: ``(yi[k]*yi[k-1] + yq[k]*yq[k-1])``,
            ``(yq[k]*yi[k-1] - yi[k]*yq[k-1])``
``z1``      ``sat(rnd(z, ZSH), 13)``
``z2``      ``rnd(z1^2, 10)``: ``rnd(z1i^2 - z1q^2, 10)``, ``rnd(2*z1i*z1q, 10)``
``z4``      ``rnd(z2^2, 10)``, formed as ``z2`` from ``z1``
``sum``     the sum of ``z4`` over the lanes
==========  ================================================================

The eighth power of the input spans far more than the word lengths hold, so
the 4-bit ``ZSH`` of the bank scales ``z`` to the signal level. It is chosen so
that the mean of ``|y|^2 / 2^ZSH`` is near 700: 5 for 16-QAM at ``G = 48``
(mean ``|y|^2`` of 23,040) and 3 for QPSK at ``G = 48`` (4,608).

The averaging register is complex, 42 bits per component, and takes
``acc = acc - (acc >> FAVG) + sum`` with the 4-bit ``FAVG`` of the bank, so
that it follows ``2^FAVG`` times the running mean without losing the fraction.
``F`` becomes the angle of ``acc``, which is the angle of the running mean
whatever ``FAVG`` the register was built under, from a 16-iteration CORDIC
with 65,536 counts to a turn, taken as a signed 16-bit value. The CORDIC takes
``m = acc >> t``, where ``t`` (0 to 14) is the smallest shift that brings both
components into -2^27 .. 2^27 - 1, in these steps:

1. ``(x, y) = (m_re, m_im)``. If both are zero the angle is 0. If
   ``x < 0``, ``(x, y) = (-x, -y)`` and ``z = 32768``, otherwise ``z = 0``.
2. For ``i = 0 .. 15``: if ``y >= 0``, ``(x, y, z) = (x + (y >> i),
   y - (x >> i), z + a_i)``, otherwise ``(x - (y >> i), y + (x >> i),
   z - a_i)``, with both shifts taken from the values before the step and
   ``a`` = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0.
3. ``F = z`` read as a signed 16-bit number (``z mod 65536``, minus 65536 from
   32768 up).

The angle of the fourth power is four times the phase step per symbol, and
``F`` is that angle in units of 2^-16 turn, so ``F`` is the step itself in
units of 2^-18 turn. It covers steps up to an eighth of a turn per symbol.

A beat entering in cycle ``e`` reads ``F`` in cycle ``e + FREQ_READ`` (8). Its
update writes ``F`` at the end of cycle ``e + FREQ_WRITE`` (46), and its
averaging register update is complete before that. A write of ``FREQ_X`` or
``FREQ_Y`` over the register port in access cycle ``W`` sets ``F`` at the end
of cycle ``W + 1``, and where it meets an update in the same cycle the write
wins. A written value
stands until the next update of a beat whose bank has ``FHOLD = 0``, so
software that supplies ``F`` also sets ``FHOLD``. The averaging register is
never written by software. Reset clears ``F`` and the averaging register.

Gradient
--------

For filter ``ab`` and tap ``n``,

``g_ab[n] = sum over k = A0..A1 of e_a[k] * conj(b[2k+1-n])``,

with ``b`` the input samples of polarization ``b`` of the same beat, samples
with negative index taken from the previous valid beat as above. Each term is
``(er*br + ei*bi) + j(ei*br - er*bi)``, and the sum is exact.

Tap update
----------

The update of a beat changes all 120 accumulator components at the end of cycle
``e + TAP_WRITE``, with ``TAP_WRITE = 40``. A beat entering in cycle ``e'``
therefore first sees the update of the beat of cycle ``e`` when
``e' >= e + D_ADAPT``, with ``D_ADAPT = 42``. Each component takes

``h = clamp(h - rs(g, MU) - L, -(2^23 - 1), 2^23 - 1)``

with ``MU`` the step-size shift of the beat's mode (``MU_CMA``, ``MU_RDE`` or
``MU_DD``, 0 to 31) and ``L = rs(h_prev, LEAK)`` for ``LEAK`` from 1 to 31, or
``L = 0`` for ``LEAK = 0``. ``h_prev`` is the value of the component before
the latest update applied to it, whether or not that update changed it, so the
leak of an update acts on the accumulator as it stood one update earlier. After reset, and after a load, centre or orthogonal
restart, ``h_prev`` equals ``h``. An update in which the unclamped value of at
least one component lies outside the range counts as one accumulator
saturation.

A beat makes no update, and leaves every ``h`` and ``h_prev`` as they are, when

- its bank has ``FREEZE`` set,
- it is suspended for loss of signal, or
- it is discarded by a tap command.

Loss of signal
~~~~~~~~~~~~~~

The input power of a polarization is the sum of ``I^2 + Q^2`` over the input
samples ``2*A0 .. 2*A1 + 1`` of the beat. A beat is suspended for loss of
signal when the power of either polarization is below ``LOS_THR`` of its bank.
The status bits ``LOS_X`` and ``LOS_Y`` hold the comparison of each
polarization for the latest beat, as at the end of cycle ``e + TAP_WRITE``.

Tap commands
------------

A tap command written in access cycle ``W`` acts at the end of cycle
``X = W + 1``, on all 60 taps at once.

=====================  ===============================================================
command                action at the end of cycle ``X``
=====================  ===============================================================
load                   ``h`` and ``h_prev`` take the staged taps, a component of
                       -2^23 taking -(2^23 - 1)
capture                the snapshot takes ``h`` as it stands at the start of ``X``
centre                 ``h`` and ``h_prev`` take the centre spike: 2^22 in the real
                       part of ``h_xx[7]`` and ``h_yy[7]``, zero elsewhere
orthogonal restart     ``h_yy[n] = conj(h_xx[14-n])`` and ``h_yx[n] = -conj(h_xy[14-n])``
                       from ``h`` at the start of ``X``, ``h_xx`` and ``h_xy`` kept,
                       and ``h_prev = h`` for every tap
=====================  ===============================================================

A load, centre or orthogonal restart discards the update of every beat that
read the old taps, that is every beat with ``e + TAP_READ <= X``. These updates
land at the end of cycles ``X`` to ``X + D_ADAPT - 1``, and none of them is
applied. Beats with ``e + TAP_READ > X`` see the new taps, and their updates
apply to them. A capture discards nothing, and the update that lands at the
end of cycle ``X`` is not in the snapshot.

Error power monitor
-------------------

For each valid beat and polarization, ``P = (sum over the adaptation lanes of
ei^2 + eq^2) >> log2(ADAPT_LANES)``, and the monitor takes
``EPM = EPM + ((P - EPM) >> 8)``. It is 28 bits, unsigned, and cleared by
reset. It runs for every valid beat, frozen or suspended ones included. The
update of the beat of cycle ``e`` is made at the end of cycle ``e + 38``, and a
clear in the same cycle wins over it.

Settings and banks
------------------

The settings have a staging copy, which software writes, and two banks. A beat
takes the bank that is active in its entry cycle and uses it in every step from
its filter output to its tap update. A commit written in access cycle ``W``
copies the staging registers into the idle bank at the end of ``W`` and makes it
the active bank from cycle ``W + 1``. Every use of a bank by a beat falls in
cycles ``e + 1 .. e + TAP_WRITE``, so the old bank is in use until the end of
cycle ``W + TAP_WRITE``, and its beats write ``F`` until the end of cycle
``W + FREQ_WRITE``. A commit whose access cycle is less than
``COMMIT_HOLD`` cycles (46) after that of the previous accepted commit
is refused. Reset makes bank 0 active and loads the staging copy and both
banks with the defaults below.

================  =========  ====================================================
field             default    use
================  =========  ====================================================
``MODE``          CMA        error form and step size
``FORMAT``        16-QAM     rings, decision levels
``FREEZE``        0          no tap updates
``CAR_N``         5          window half-length of the carrier search
``G``             48         grid step, output units
``R2``            30413      CMA radius squared, ``13.2 * 48^2``
``MU_CMA``        6          step-size shift in CMA
``MU_RDE``        6          step-size shift in RDE
``MU_DD``         8          step-size shift in DD
``LEAK``          0          leak shift, 0 for none
``ERRSH_CMA``     12         error shift in CMA
``ERRSH_RDE``     12         error shift in RDE
``ERRSH_DD``      0          error shift in DD
``FAVG``          8          averaging shift of the frequency estimate
``ZSH``           5          input scaling shift of the frequency estimate
``FHOLD``         0          hold ``F`` and its averaging register
``LOS_THR``       1024       loss-of-signal power threshold
================  =========  ====================================================

Settings per format
-------------------

The reset values suit 16-QAM. For each format, software stages the settings
below and commits them with ``MODE`` set to CMA, and once the signal is open it
commits them again with ``MODE`` set to DD and ``FHOLD`` as the last row gives.
``FHOLD`` is 0 in the CMA commit. The 16-QAM row, which was chosen with a
frequency offset, differs from the reset values in ``MU_DD``, ``CAR_N`` and
``FHOLD`` in DD.

=================  ======  ======  ======  =======
field              QPSK    16-QAM  64-QAM  256-QAM
=================  ======  ======  ======  =======
``G``              96      48      28      14
``R2``             18432   30413   45472   46491
``MU_CMA``         6       6       8       8
``MU_RDE``         6       6       8       8
``MU_DD``          8       7       10      8
``ERRSH_CMA``      12      12      12      12
``ERRSH_RDE``      12      12      12      12
``ERRSH_DD``       0       0       0       0
``CAR_N``          7       7       7       5
``FAVG``           8       8       12      10
``ZSH``            5       5       5       5
``FHOLD`` in DD    0       1       0       1
=================  ======  ======  ======  =======

The rows hold for an input at which the centre spike shows a grid step of 96,
48, 24 and 12 (QPSK to 256-QAM), so a larger ``G`` raises the gain of the
taps. ``R2`` is the mean of ``|a|^4`` over the mean of ``|a|^2`` for the points
``a`` of the format at step ``G``, rounded to an integer. The rows were chosen with a residual offset
of 200 MHz, a linewidth of ``dvTs = 1e-4`` and 3,000 beats of CMA before DD, for
the fewest wrong DD decisions at 0.5 dB below to 2.5 dB above the SNR of a BER
of 1e-2. RDE was not run, so ``MU_RDE`` and ``ERRSH_RDE`` follow the CMA
values, and ``ZSH`` was not varied.

Latency and flow
----------------

The datapath has no stall. A beat entering in cycle ``e`` leaves with
``o_valid`` high in cycle ``e + LATENCY``, ``LATENCY = 8``, in every mode and
for any pattern of gaps. Nothing in the output depends on where the gaps fall
except through the entry cycles in the rules above.

Error unit pipeline
~~~~~~~~~~~~~~~~~~~

The cycle numbers above follow from the stages of the error unit
(``nc_eq_err``), which the package ``nc_eq_pkg`` holds as ``EQ_LAT_SEARCH``
(23) and ``EQ_LAT_ERR`` (27). The unit takes a beat from the filter output in
cycle ``e + 8``. The table gives the cycle at whose end each step of a beat is
registered. The search and the frequency estimate run side by side up to the
metric, and the adaptation lanes wait in a delay line for the search.

=====================================================================  =========  =================
step                                                                   ``e +``    unit
=====================================================================  =========  =================
search symbols, frequency symbols, ``F`` copied into each search lane  8          search, frequency
rotation index ``u_k``, products ``z``                                 9          search, frequency
quarter-wave banks of ``u_k``, ``z1``                                  10         search, frequency
``trig(u_k)`` and quadrant turn, ``z1^2``                              11         search, frequency
derotation products, ``z2`` with its sum and difference                12         search, frequency
``v`` in four copies per lane, partial products of ``z4``              13         search, frequency
test phase products, ``z4``                                            14         search, frequency
``w``, sum of ``z4``                                                   15         search, frequency
levels of ``w``, averaging register                                    16         search, frequency
distance, ``m = acc >> t``                                             17         search, frequency
metric, CORDIC fold                                                    18         search, frequency
window pairs                                                           19         search
window sums                                                            20         search
argmin levels 1, 2 and 3, one in each cycle                            21 to 23   search
winning phase ``bw`` (argmin levels 4 and 5)                           24         search
index ``32*bw + u_k``, symbol and table of ``bw``                      25         search
products at ``bw``, banks of the carrier table                         26         search
``w`` at ``bw``, carrier ``(c, s)``                                    27         search
levels of the decision, ``G*c`` and ``G*s``                            28         search
odd multiples of ``G*c`` and ``G*s``                                   29         search
``dd``                                                                 30         search
``p`` of the adaptation lanes                                          27         error
ring, and ``p - R2``                                                   28         error
``p - R2`` or ``p - q_r * G^2``                                        29         error
``y * (p - ...)`` in three partial products                            30         error
low half of ``e_raw + 2^(ERRSH-1)``                                    31         error
high half of ``e_raw + 2^(ERRSH-1)``                                   32         error
shift by ``ERRSH``                                                     33         error
``e``, saturated, read by the gradient in ``e + 35``                   34         error
lane power ``ei^2 + eq^2``                                             35         error monitor
two sums of eight lanes, then ``P``                                    36, 37     error monitor
``EPM``                                                                38         error monitor
CORDIC iteration ``i`` (0 to 12), low half                             19 + 2i    frequency
CORDIC iteration ``i``, high half                                      20 + 2i    frequency
iteration 13, low half of ``y``, and ``z`` after iterations 13 and 14  45         frequency
iteration 13, high half of ``y``, and ``F``                            46         frequency
=====================================================================  =========  =================

Every CORDIC iteration adds its 30-bit words in two cycles, the low half
first, because a full-width carry chain does not fit one cycle at the slow
corner. The mean ``m`` is registered before the fold, and the error of the mode
is added to its rounding constant in two cycles, for the same reason.
Iteration 13 changes ``y`` and ``z``, and iteration 14 only ``z``, by
``a_14 = 1`` in the direction of the sign of ``y`` after iteration 13. Both
values of ``z`` after iteration 14 are formed in cycle ``e + 45``, and the
sign of the high half of ``y`` picks one of them in cycle ``e + 46``.
Iteration 15 changes nothing, because ``a_15 = 0``.

Each beat takes ``FAVG`` and ``FHOLD`` from its bank when its sum enters the
averaging register in cycle ``e + 16``, one cycle ahead as registered
settings, and carries the decision to write ``F`` down the CORDIC pipeline.
No step after cycle ``e + TAP_WRITE`` reads a bank.

Nets that reach many lanes are registered close to their readers, so that no
wire crosses the unit within a stage:

- ``F`` is copied into each search lane in cycle ``e + 8``, so the beat still
  reads ``F`` as it stands in that cycle (``FREQ_READ = 8``).
- Each derotated symbol ``v`` is registered four times, once for each group of
  four test phase products.
- The slicer edges and points of the search and the grid step of the decision
  are copied into every lane that reads them, in the cycle before their use,
  from the bank of the beat that will use them.
- The index of each quarter-wave lookup is registered once for each of the
  four banks of the table.
- The addresses of the delay line that holds the adaptation lanes are
  registered copies of its pointer, and its read data are registered before
  the power ``p`` is formed.

The input ports of the error unit come from other units of the block and may
change early in the cycle, so the layout gives each of them a long hold delay
on its input net. To keep that delay out of the unit's logic, every input port
reaches the unit's own registers through a select at most, and any other logic
on a bank field starts from a register. The symbols enter the delay line and
the input registers of the frequency estimates, the valid bit and the bank tag
enter the beat's tag registers, and the ``F`` write and the EPM clear enter
``F`` and ``EPM`` through the selects by which they win over an update.

A bank field is selected from the bank of the beat by the beat's tag, which
enters with the beat in cycle ``e + 8`` and moves down the pipeline with it.
Each selected field, and each value formed from it, also moves down the
pipeline with its beat, one stage a cycle, up to its last use, so that two
beats of different banks never share a copy. Outside the search and the
averaging register, whose ``FAVG`` and ``FHOLD`` are taken as given above, the
table gives the cycle at whose end each field is selected and the first use of
the copy. All of these cycles lie in ``e + 1 .. e + TAP_WRITE``.

================================  =========  =============================================================
field                             ``e +``    first use
================================  =========  =============================================================
``ZSH``                           8          rounding constant of ``z`` in ``e + 9``
``G``                             25         ``G^2`` in ``e + 26``
``FORMAT``                        26         thresholds ``(q_i + q_(i+1))/2 * G^2`` in ``e + 27``
``FORMAT`` and ``R2``             27         ``q_r * G^2`` and ``p - R2`` in ``e + 28``
``MODE``                          28         choice of ``p - R2`` or ``p - q_r * G^2`` in ``e + 29``
``MODE`` and the three ``ERRSH``  29         ``ERRSH`` of the mode and its rounding constant in ``e + 30``
``MODE``                          30         choice of ``e_raw`` in ``e + 31``
================================  =========  =============================================================

The carrier search is a layout partition of its own, with budgets of its own,
and is outside this rule. It takes the unit's bank, tag, valid and symbol
inputs directly and reads its bank fields one cycle ahead of their use, as in
the list above. Its output ``dd`` is an internal path of the error unit.

The last two argmin levels compare the four remaining sums in all six pairs
at once, and the lowest index among the least sums wins, as in the tree.

None of these changes a value. With ``EQ_LAT_ERR = 27``, ``TAP_WRITE =
8 + 27 + 4 + 1 = 40`` and ``D_ADAPT = 42``. The tap commands discard the
updates landing in cycles ``X`` to ``X + 41``, and an update with an
accumulator saturation is counted in ACC_SAT_COUNT and sets ERRORS.ACC_SAT at
the end of cycle ``e + TAP_WRITE + 1`` (``e + 41``), the cycle after it lands.
``COMMIT_HOLD``
is the larger of ``TAP_WRITE`` and ``FREQ_WRITE``, 46, so that a commit is
refused until every beat of the old bank has also written ``F``. The gradient
writes the input window of a beat in cycle ``e + 1`` and reads it in cycle
``e + 33``, so its delay line is 64 words deep.
