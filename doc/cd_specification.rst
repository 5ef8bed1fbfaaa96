CD compensator specification
============================

The CD compensator removes the bulk chromatic dispersion of the fibre at the
front of the receiver, ahead of the equalizer. It filters each polarization at
two samples per symbol with an overlap-save filter in the frequency domain, one
frame per polarization per clock, and its output beat has the form of the
equalizer's input beat. The filter is a set of complex coefficients, one per
frequency bin, which software computes for the link and writes over the
register port. The block has its own top, ``nc_cd_top``, and its own register
port, and it runs without the other blocks. Ports and registers are given in
the CD compensator interface.

This document gives every number and rule that a bit-exact model of the block
needs. All arithmetic is on integers of unlimited width unless a width is
stated, and ``>>`` is a shift towards minus infinity.

=====================  =============================================================
operator               value
=====================  =============================================================
``rnd(v, s)``          ``(v + 2^(s-1)) >> s``, rounding half up
``sat(v, w)``          ``v`` limited to ``-2^(w-1) .. 2^(w-1) - 1``
``bitrev_b(p)``        the ``b`` low bits of ``p`` in reverse order
=====================  =============================================================

Parameters
----------

The package ``nc_cd_pkg`` holds these values, given for the full size and for
the 8-lane build (``NC_LANES=8``).

==================  =========  =======  ==================================================
name                128 lanes  8 lanes  meaning
==================  =========  =======  ==================================================
``CD_LANES``        128        8        symbols per beat and polarization
``CD_SAMPLES``      256        16       samples per beat and polarization, ``S`` below
``CD_FFT_N``        512        32       transform size, ``N`` below
``CD_FFT_L``        9          5        butterfly columns, ``L = log2 N``
``CD_REF_DELAY``    128        8        ``N/4``, the delay at which every set is centred
``CD_IN_SHIFT``     3          3        left shift of a sample into the forward transform
``CD_OUT_SHIFT``    3          3        right shift of the inverse output to a sample
``CD_FFT_LAT``      19         9        cycles through one transform
``CD_HOLD``         20         10       cycles from the entry of a beat to its bank read
``CD_LAT``          43         23       cycles from the entry of a beat to its output
==================  =========  =======  ==================================================

Samples at the ports are 9-bit two's complement integers in I and Q. Inside
the transforms every component is a 14-bit two's complement word. Twiddle
components are 12-bit unsigned with 11 fractional bits, and coefficients have
10-bit two's complement I and Q with 8 fractional bits, so unity is 256.

Frames
------

A beat is one cycle with ``i_valid`` high. It holds ``S`` samples of each
polarization, sample 0 the earliest, and it enters in the cycle at whose
closing edge it is sampled. Each polarization keeps the samples of its previous
beat as its history. The history is zero after reset and is kept across any
gap, so the output does not depend on where the gaps fall.

The frame of a beat is ``f[n] = history[n]`` for ``n < S`` and
``f[n] = beat[n - S]`` for ``S <= n < N``. The forward transform takes
``8*f[n]`` in each component, which is exact in 14 bits. Its bins are
multiplied by the coefficients of the beat's bank, the inverse transform is
taken, and output sample ``m`` of the beat is formed from sample ``S + m`` of
the inverse. The first ``S`` samples of the inverse are circularly aliased and
are discarded.

In exact arithmetic, and with ``h`` the inverse DFT of the coefficients
divided by 256, the output is therefore the linear convolution of the input
stream with ``h`` whenever ``h[n]`` is zero for ``n`` from ``S + 1`` to
``N - 1``. Sample ``m`` of beat ``b`` is then
``sum over n = 0..S of h[n] * x[b*S + m - n]``, with ``x`` the stream of input
samples counted from beat 0.

Transform
---------

Both transforms use one flow graph of ``L`` radix-2 decimation-in-frequency
columns, numbered ``c = 0 .. L-1``, and differ only in the direction of the
twiddles and in the scaling. Column ``c`` has the span ``h = N >> (c+1)``. For
every position ``p`` with ``p AND h = 0`` it forms the exact sums

``s[p] = v[p] + v[p+h]`` and ``s[p+h] = v[p] - v[p+h]``

of its input words ``v``, in each component. Each output position then takes
the trivial part of its twiddle, the scaling of the column and, where it has
one, the non-trivial part of its twiddle, in this order.

Twiddle exponents
~~~~~~~~~~~~~~~~~

The twiddle of output position ``p`` of column ``c`` is ``W^E(c, p)``, with
``W = exp(-j*2*pi/N)`` in the forward transform and its conjugate in the
inverse. The columns are taken in groups of three from column 0, a radix-8
step each, and the last group is smaller when ``L`` is not a multiple of three.
Group ``g = c div 3`` covers blocks of ``M = N >> 3g`` positions and has
``R = min(3, L - 3g)`` columns. With ``sub = c mod 3``, ``o = p mod M``,
``n_hi = o div (M >> R)`` and ``n_lo = o mod (M >> R)``:

==================================================  ================================================
case                                                ``E(c, p)``
==================================================  ================================================
``sub = R - 1``, the last column of the group       ``n_lo * bitrev_R(n_hi) * (N/M) mod N``
otherwise, if bit ``R-1-sub`` of ``n_hi`` is set    ``(n_hi mod 2^(R-1-sub)) * 2^sub * (N >> R)``
otherwise                                           0
==================================================  ================================================

The function ``cd_twiddle_exp`` of ``nc_cd_pkg`` is this rule. Each exponent is
split as ``E = q*(N/4) + r`` with ``q`` from 0 to 3 and ``r`` from 0 to
``N/4 - 1``, so the twiddle is a quarter turn ``(-j)^q`` (forward) or ``j^q``
(inverse) times ``W^r``.

Trivial part and scaling
~~~~~~~~~~~~~~~~~~~~~~~~

The quarter turn is applied to the exact sum and is exact. A factor of ``-j``
maps ``(x, y)`` to ``(y, -x)``, and a factor of ``j`` maps it to ``(-y, x)``.
The forward transform then halves in the odd columns and the inverse in the
even columns. A halving column takes ``sat(rnd(t, 1), 14)`` of each rotated
component ``t``, and any other column takes ``sat(t, 14)``. The halving
saturates only for ``t = 16383`` or ``t = 16384``, where ``rnd`` gives 8192.

Non-trivial part
~~~~~~~~~~~~~~~~

A position with ``r`` not zero is then multiplied by ``W^r``. With
``C = round(2048*cos(2*pi*r/N))`` and ``D = round(2048*sin(2*pi*r/N))``,
rounded half away from zero, and ``x + jy`` the scaled word, the result is

=========  ======================================  ======================================
           real part                               imaginary part
=========  ======================================  ======================================
forward    ``sat(rnd(x*C + y*D, 11), 14)``         ``sat(rnd(y*C - x*D, 11), 14)``
inverse    ``sat(rnd(x*C - y*D, 11), 14)``         ``sat(rnd(y*C + x*D, 11), 14)``
=========  ======================================  ======================================

with each sum of products exact. A position with ``r = 0`` passes unchanged.
The package ``nc_cd_twiddle_pkg`` holds ``C`` and ``D`` of ``W_512^i`` for
``i = 0 .. 127`` as ``CD_TW_COS`` and ``CD_TW_SIN``, and an ``N``-point
transform reads entry ``i = r*512/N``.
``C`` reaches 2048 at ``i = 1``, which is why the components take 12 bits, and
the eighth-turn twiddle (``i = 64``) has ``C = D = 1448``.

Columns
~~~~~~~

A column with any non-trivial position takes three register stages
(butterfly, products, sum with rounding and saturation), and its positions
with ``r = 0`` are delayed to stay aligned. Every other column takes one.

======  ======  ===========  =======  ======  ===========  =======  ========  ========
column  512 points                    32 points                     halves in
------  ----------------------------  ----------------------------  ------------------
\       span    non-trivial  stages   span    non-trivial  stages   forward   inverse
======  ======  ===========  =======  ======  ===========  =======  ========  ========
0       256     128          3        16      8            3        no        yes
1       128     0            1        8       0            1        yes       no
2       64      440          3        4       20           3        no        yes
3       32      128          3        2       0            1        yes       no
4       16      0            1        1       0            1        no        yes
5       8       384          3                                      yes       no
6       4       128          3                                      no        yes
7       2       0            1                                      yes       no
8       1       0            1                                      no        yes
======  ======  ===========  =======  ======  ===========  =======  ========  ========

The stages add up to ``CD_FFT_LAT``. The forward transform halves 4 times at 512
points and 2 times at 32, and the inverse 5 and 3 times, so the two transforms
together divide by ``N`` and the gain from an input sample to the inverse
output is 8.

Bin order
~~~~~~~~~

After the last column, position ``p`` holds bin ``bitrev_L(p)``. The ports of
the transform are in natural order in both directions, so bin ``k`` of the
forward output and input ``k`` of the inverse are at index ``k``, and the
permutations are wiring.

Coefficient multiply
--------------------

Bin ``k`` of the forward output, ``br + j*bi``, is multiplied by coefficient
``k`` of the beat's bank, ``hr + j*hi``:

``re = sat(rnd(br*hr - bi*hi, 8), 14)``, ``im = sat(rnd(br*hi + bi*hr, 8), 14)``

with each sum of products exact. The result is input ``k`` of the inverse
transform. The block applies the coefficients exactly as written and assumes
neither symmetry nor unit magnitude, so a set can also carry a gain, a timing
shift or a measured response.

Output
------

Output sample ``m`` (0 to ``S - 1``) of a beat is
``sat(rnd(z[S + m], 3), 9)`` in each component, with ``z`` the inverse
output. The output takes the full 9-bit range of -256 to 255, so that an
isolated input sample of -256 passes the pure delay without saturation.

Input range
-----------

A bin of the forward output sums ``N`` input words and is halved 4 times at
512 points and 2 times at 32, so its coherent gain is 32 at 512 points and 8
at 32, in units of ``8*sample``. A constant or a pure tone adds coherently, and a
constant input component of 32 counts or more saturates the forward transform at 512
points (128 counts at 32 points). Noise-like signals such as dispersed QAM
spread their power over all bins and are the input that the word widths are
set for. A constant or a strong tone must be removed ahead of the block.

Reference delay
---------------

Every coefficient set is centred at ``CD_REF_DELAY``, the middle of the span of
``S + 1`` samples that the overlap holds. The pure delay
``H[k] = 256*(-j)^k`` gives ``h[n] = 1`` at ``n = CD_REF_DELAY`` and zero
elsewhere, so output sample ``m`` of beat ``b`` is input sample
``b*S + m - CD_REF_DELAY``. A dispersion set is that delay times the inverse of
the fibre's response. Because every set has the same delay, a commit never
shifts the stream, and no sample is lost or repeated at a switch.

Reset loads the pure delay into both banks. Its coefficients are exact, and
its multiply returns every bin unchanged, but the halvings and twiddle
products of both transforms round. The output is therefore the delayed input
only nominally, within the rounding error of the transforms and only for
input within the range above. Tests compare the output with the fixed-point
twin, and a test of sample order and count marks the stream with impulses well
above the rounding error.

Coefficient function
--------------------

Software computes the coefficients of a link and writes them in natural bin
order. Bin ``k`` is at the baseband frequency ``f_k = k*Fs/N`` for ``k < N/2``
and ``(k - N)*Fs/N`` from ``N/2`` on, with ``Fs`` = 122.88 GS/s, two samples
per symbol at 61.44 GBd. The block applies any set, and the set below is the
one that the model computes for a dispersion and that the targets use.

``D`` is the accumulated dispersion of the link in ps/nm, and it is positive
for standard single-mode fibre. Positive ``D`` delays the longer wavelengths,
which lie at the negative baseband frequencies, so the group delay of the
fibre is ``tau(f) = -D*lambda^2*f/c`` and its response is

``H_fibre(f) = exp(j*pi*D*lambda^2*f^2/c)``

with ``lambda`` = 1550 nm and ``c`` = 299,792.458 nm/ps. The set is the
inverse of that response times the pure delay, limited in band and tapered in
time:

``G[k] = B(f_k) * exp(-j*pi*D*lambda^2*f_k^2/c) * (-j)^k``

``g[n] = T(n) * IDFT(G)[n]``

``H[k] = DFT(g)[k]``

with the DFT and its inverse of size ``N``. Each component of ``256*H[k]`` is
then rounded half away from zero and limited to -512 .. 511.

The band limit ``B(f)`` is 1 for ``|f| <= F_PASS``, 0 for ``|f| >= F_STOP``
and ``(1 + cos(pi*(|f| - F_PASS)/(F_STOP - F_PASS)))/2`` between them, with
``F_PASS = 0.28*Fs`` (34.41 GHz) and ``F_STOP = 0.32*Fs`` (39.32 GHz). It is
required, because over the whole sampled band the response spreads by
``D*lambda^2*Fs/c``, which at 2,400 ps/nm is 2.36 ns or 290 samples, more
than the ``S + 1`` samples that the overlap holds.

The taper ``T(n)`` keeps ``g`` within samples 0 to ``S``, where the overlap-save
is exact. It is 1 for ``TAPER <= n <= S - TAPER``, it is
``(1 - cos(pi*(n + 1)/(TAPER + 1)))/2`` for ``n < TAPER`` and ``T(S - n)``
for ``S - TAPER < n <= S``, and it is 0 from ``n = S + 1`` on, with
``TAPER = 16``. The taper is kept to the ends of the support, because a taper
over the whole response costs SNR.

Banks and epochs
----------------

The coefficients have a staging copy, which software writes, and two banks.
A commit copies the staging copy into the idle bank in one cycle, makes it the
active bank and advances the 8-bit epoch, which wraps. Every beat takes a tag
of the bank and epoch that are active in its entry cycle, and the tag travels
beside the beat to the output, where the epoch leaves on ``o_epoch``.

The only read of a bank is the coefficient select. A beat entering in cycle
``e`` reads the bank of its tag in cycle ``e + CD_HOLD`` into a local
coefficient register, and the multiply uses that register. After a commit in
access cycle ``W`` the previous bank is the idle bank, but the beats that
entered up to cycle ``W`` still read it, the last of them in cycle
``W + CD_HOLD``. The next commit writes the idle bank at the end of its own
access cycle, so it is safe from access cycle ``W + CD_HOLD`` on, and a commit
in the ``CD_HOLD - 1`` cycles before that is refused. The register-level rules
are given in the CD compensator interface.

The tag fans out to every bin of the select, so it reaches them through
registered copies, one per group of bins and with the same depth for every
group. This changes no value.

Saturation events
-----------------

Every saturation clamps the value, and none wraps. Each polarization reports
one event per beat at each of four places, whatever the number of clamped
values.

=========  ========================================================================
place      saturations counted
=========  ========================================================================
``FWD``    any value clamped in a column or twiddle product of the forward transform
``MUL``    any value clamped in the coefficient multiply
``INV``    any value clamped in a column or twiddle product of the inverse transform
``OUT``    any component of an output sample clamped to -256 .. 255
=========  ========================================================================

Pipeline
--------

The datapath has no stall, and each unit has a fixed number of register
stages. The table gives, for a beat entering in cycle ``e``, the cycles at
whose end each step is registered.

=================================================================  ====================  ==================
step                                                               ``e +`` at 128 lanes  ``e +`` at 8 lanes
=================================================================  ====================  ==================
input register, frame and history, tag                             0                     0
forward transform, one to three stages per column                  1 .. 19               1 .. 9
coefficient select from the bank of the tag                        20                    10
multiply, rounding and saturation                                  21 .. 22              11 .. 12
inverse transform                                                  23 .. 41              13 .. 21
discard, rounding and saturation, output register                  42                    22
=================================================================  ====================  ==================

The beat leaves with ``o_valid`` high in cycle ``e + CD_LAT``, where
``CD_LAT = 1 + 2*CD_FFT_LAT + 3 + 1``. The coefficient select falls in cycle
``e + CD_HOLD`` with ``CD_HOLD = 1 + CD_FFT_LAT``.
