Fine acquisition (itz_facq)
===========================

``itz_facq`` takes the candidates of the coarse search one at a time, starts
a tracking channel in fine mode for each, collects the channel's early,
prompt and late dumps into an R(n) buffer, and decides bit edge, Doppler rate
and Doppler with the double-FFT method of the "Sparse-Doppler double-FFT
acquisition" paper (Sections 3.2 and 3.3). Every candidate ends with exactly
one handover record. Up to eight candidates are collected at the same time
(one slot each), and one processing engine works through the collected slots
in slot order.

The arithmetic below is exact. The bit-accurate model reproduces it, and the
results are bit-identical given the same dumps and registers.

Ports
-----

The port list is fixed by the top level. The groups are listed here with the
meaning of the fields that this unit defines.

.. list-table::
   :header-rows: 1

   * - Group
     - Direction
     - Use
   * - ``cfg_*``
     - in
     - ``FA_CFG``, ``FA_RATE_THR``, ``FA_RES_THR``, ``HZ_TO_NCO``,
       ``NOM_CODE_FREQ`` and ``CTRL[1]`` (``cfg_enable``). ``HZ_TO_NCO``
       is 64 bits wide and holds ``round(2^72 / fs)`` (144,256,063,137,514
       at 32.736 Msps and 577,024,252,550,054 at 8.184 Msps). The enable is
       sampled when a candidate is popped, the NCO factors during its
       dispatch, T and NB when its channel starts, and every field again
       when its processing starts. You must not change them while
       candidates are in flight.
   * - ``cand_*``
     - in
     - Candidate record of the interface specification.
   * - ``claim_*``, ``return_*``, ``revoke_*``
     - both
     - Channel ownership protocol of the internal interfaces.
   * - ``fst_*``
     - out
     - Fine start of a channel (see Dispatch).
   * - ``fdump_*``
     - in
     - One fine dump a cycle at most, taps 0 early, 1 prompt, 2 late.
   * - ``stop_*``
     - in
     - A channel stopped in the tracking unit.
   * - ``chan_active``
     - in
     - A bit per running channel, from the tracking unit (see Aborts).
   * - ``ho_*``
     - out
     - Handover to the loop engine (see Handover).
   * - ``fft_*``
     - both
     - Client ``f`` of the shared FFT engine.
   * - ``rec_*``
     - out
     - Handover records to the acquisition ring.
   * - ``fine_error``
     - out
     - One-cycle pulse for every late record.

Notation
--------

``T`` is ``FA_CFG`` T in ms, ``NB`` the dumps per bit (N_B), ``NB0`` the rate
bin count (N_B0) and ``Nf = 2^max(6, FA_CFG log2 N_f)`` the residual FFT size.
A value of ``NB0`` of zero is taken as one and a value above 64 as 64, and
a log2 N_f above 10 is taken as 10. ``T``
must lie from 20 to 500, ``NB`` from 1 to 20 and ``T >= NB``.

A 4,092-chip code (a long code) has a period of 4 ms, and in fine mode its
channel dumps every 1,023 chips, so every dump of every code spans 1 ms.
For a long code ``NB`` is 4 whatever ``FA_CFG`` holds, and the bit is the
code period, signed by its secondary chip and data. ``len`` is the code
length in chips (1,023 or 4,092). ``>>>`` is an
arithmetic right shift (floor), ``sat_w(x)`` clamps ``x`` to
``[-(2^(w-1)-1), 2^(w-1)-1]`` and ``bitlen(x)`` is the number of bits of a
non-negative ``x`` (``bitlen(0) = 0``). All products are exact before the
stated shift.

Signal model used by the tests
------------------------------

Rate is df/dt in Hz/s throughout. The paper's signal model, its equation (1),
writes the phase with alpha t^2, which would double the rate, so the model
below replaces it. With the dump period ``Ts = 1 ms`` and ``t`` counted from the start of the
first kept dump R(0), the carrier phase of the received signal relative to
the channel's carrier NCO is

``phase(t) = 2 pi (f0 t + alpha t^2 / 2)``

and dump ``n`` of tap ``k`` is

``R_k(n) = A a_k B(n) sinc(f(t_n) Ts) exp(j phase(t_n)) + w_k(n)``, with
``t_n = (n + 1/2) Ts`` and ``f(t) = f0 + alpha t``.

``B(n)`` is the data sign of the bit that holds dump ``n``. Bit edges fall on
the dumps ``n`` with ``n = b0 (mod NB)``, so dumps ``b0 + j NB`` to
``b0 + (j+1) NB - 1`` share one sign. For a long code every code period is
one symbol, and ``B(n)`` is the product of the data sign (+1 on a pilot)
and the signal's chip of the 25-chip secondary code, which the tracking
unit does not remove. The unit does not know these signs, but it
knows the edge ``b0`` from the code phase (see Dispatch). ``a_k`` is the correlation of
the tap for a code error ``e`` in chips and tap offsets ``s_k`` of ``-1/2``,
``0`` and ``+1/2`` chip. It is ``1 - |e + s_k|`` for a C/A code. For a BOC
slot the fine taps correlate with the code and its subcarrier, and ``a_k =
R(e + s_k)`` with the BOC(1,1) correlation ``R(x) = 1 - 3|x|`` for ``|x| <=
1/2``, ``|x| - 1`` for ``1/2 < |x| <= 1`` and 0 beyond. An aligned BOC code
(``e = 0``) then gives 1 on the prompt and -1/2 on the early and late taps.
``w_k(n)`` is complex Gaussian noise with ``E|w|^2 = 1``, correlated between
taps as the code correlation of their offsets. ``A^2 = C/N0 * Ts``, so 30
dB-Hz gives ``A = 1``. The test
scales the result to 28-bit dumps by a factor it chooses.

The truth values that the tests compare with are ``b0``, ``alpha`` and the
Doppler ``f(t_c)`` at the centre ``t_c`` of the residual window (Residual
transform). The target trials use ``e = 0``, the aligned code of the paper's
model. A code error of 0.25 chip costs up to 2.5 dB, which one corner case
covers at a higher C/N0.

R(n) buffer
-----------

A slot keeps ``D = T + 2 NB - 1`` dumps (at most 539 of the 540 entries per
tap), so every bit-edge hypothesis has ``T`` differential products. Each
entry holds three taps of 16-bit I and Q.

For a long code ``NB = 4``, so ``D = T + 7`` (at most 507), and every
other rule of the unit is that of a C/A code with ``NB = 4``, except where a
long code is named.

Requantization. The first kept dump of a slot sets the shift
``s = max(0, bitlen(M) - 11)``, where ``M`` is the largest of the six
magnitudes ``|I|``, ``|Q|`` of its taps. Every kept dump of the slot is then
stored as ``R = sat_16((x + h) >>> s)`` per component, with ``h = 2^(s-1)``
(zero when ``s = 0``). Noise then sits about three bits below the clamp, and
a slot with a strong signal keeps the same headroom.

Rate stage
----------

The rate stage runs once per tap ``t`` (0 early, 1 prompt, 2 late).

Differential products, for ``n = 0 .. Np-1`` with ``Np = T + NB - 1``:

``p = R(n + NB) conj(R(n))`` (exact, 33 bits per component), and
``d(n) = sat_18((p + 2^11) >>> 12)`` per component.

Noise estimate of the tap: ``W_t = sum over n = 0 .. T-1 of d_I(n)^2 +
d_Q(n)^2``.

Rate bins (high-dynamic build). Bin ``k`` runs from 0 to ``NB0``, so the
transform has ``NB0 + 1`` bins from -500 to +500 Hz/s inclusive. The two end
bins are different rates and nothing wraps. In 2^-16 Hz/s,

``a_k = -32768000 + k * STEP[NB0]``, with ``STEP[m] = floor(65536000 / m +
1/2)`` (a constant table, 1,024,000 at ``NB0 = 64``).

The phase step per product, in 2^-32 cycle, is ``q_k = (a_k * 1099512 +
2^23) >>> 24`` (``alpha Ts^2``). The product ``a_k * 1099512`` is exact (at
most 46 bits and sign). The derotation step is ``inc_k = NB * q_k mod
2^32``. The phase of product ``n`` is ``theta = n * inc_k mod 2^32``
and the table index is ``u = theta[31:24]``.

Sine table: ``Cs[u] = round(32767 cos(2 pi u / 256))`` and ``Sn[u] =
round(32767 sin(2 pi u / 256))``, rounding half away from zero. The hardware
holds only the quarter wave ``Sn[0 .. 64]`` (65 entries of 15 bits) and
folds it by quadrant. The generator checks that the folded values equal both
full tables at all 256 indices.

Derotation: ``e_I = (d_I Cs + d_Q Sn + 2^14) >>> 15`` and ``e_Q = (d_Q Cs -
d_I Sn + 2^14) >>> 15`` (19 bits). In the terrestrial build there is one bin
with ``a_0 = 0`` and ``e(n) = d(n)``.

Block sums. For every bit-edge hypothesis ``b0 = 0 .. NB-1`` there are ``J =
floor(T / NB)`` blocks, and block ``j`` is

``S(b0, j) = sum of e(n) for n = b0 + j NB .. b0 + (j+1) NB - 1``.

Both dumps of every product of a block lie in two whole bits, so the block
carries one data sign ``B_j B_(j+1)``. When ``T`` is not a multiple of
``NB`` the last ``T - J NB`` products of each hypothesis are not used. The
hardware forms the sums from one running sum of ``e(n)`` and its value ``NB``
products earlier, so every product is derotated once per bin and tap.

Bit-sign selection. The blocks are combined coherently with the signs chosen
one block at a time against the running sum:

- ``C = S(b0, 0)`` and ``sigma_0 = +1``,
- for ``j = 1 .. J-1``: ``Cq = C >>> 6`` per component, ``dot = S_I Cq_I +
  S_Q Cq_Q``, ``sigma_j = +1`` when ``dot >= 0`` and ``-1`` otherwise, and
  ``C = C + sigma_j S(b0, j)``.

The statistic of the cell (tap, ``b0``, ``k``) is ``M = C_I^2 + C_Q^2``
(at most 60 bits). It is formed from the whole sum, because at ``NB = 1``
adjacent rate bins can differ by less than the rounding step of a sum
shifted right by 6 bits.

The signed coherent sum is used rather than the sum of block magnitudes for
three reasons. It keeps the coherent gain of the
paper's equation (11), so the statistic grows as the square of the block
count against noise that grows linearly. It yields the bit signs that the
residual stage needs for the data wipe-off. It costs one multiply-add per
block. A sign error of an early block is recovered by the later blocks,
because the reference is the running sum.

Rate transform choice. The reference's per-block 64-point FFT over rate is
not used. At ``NB = 20`` its bins are 781 Hz/s wide, and a rate half a bin off
leaves about 1 rad of phase ramp per bit block, which sign selection cannot
remove. The direct transform above has bins of ``1000/NB0`` Hz/s (15.625 at
``NB0 = 64``) over the whole record.

Cell choice and rate test. The cells are visited with tap outermost, then
``k``, then ``b0``, and the best cell is the first one with the largest
``M``. Its tap ``t*``, bin ``k*`` and hypothesis ``b0*`` are kept. For a
long code only the cells of the known edge ``b0`` take part, so ``b0* =
b0``. The rate
test passes when ``M * 2^8 >= FA_RATE_THR * W_t*`` (the threshold is
unsigned 8.8). Under noise alone and with fixed signs, ``E|C|^2 = W``, so the
threshold is a multiple of the noise estimate. For a false-alarm probability
``Pfa`` over ``K = 3 (NB0 + 1) NB`` cells (``3 (NB0 + 1)`` for a long
code) the chi-square threshold with two
degrees of freedom is ``ln(K / Pfa)``. Sign selection raises the noise-only
statistic by an amount that grows with ``J``, so set the register from the
model's noise-only runs rather than from the formula alone.

Rate statistic (record word 1, [63:48]): ``sat(M * 2^8 >> bitlen(W_t*))``
to 16 bits, an 8.8 ratio against ``W`` rounded up to a power of two.

Bit edge. The bit edge is ``b0*`` from the rate stage. The residual stage does not revisit it. An edge one dump off
loses only about 0.45 dB of coherent peak, which is less than the loss of a
rate half a bin off. In a floating-point run of the signal model at 30 dB-Hz
(T = 500 ms, NB = 20), letting the coherent peak choose between the two best
edges gave the wrong edge in 15 of 100 trials, against 3 of 200 for the edge
of the rate stage.

Residual stage
--------------

When the rate test fails the candidate fails and no FFT job is issued.
Otherwise the residual stage evaluates the bins ``k*-W`` to ``k*+W`` that
lie in ``0 .. NB0`` (bin 0 alone in the terrestrial build), on tap ``t*``
and edge ``b0*``. ``W`` is 1 for a C/A code, where each bin is run with both
data sequences (polarities), and 4 for a long code, where each bin is run
once with the data signs of its symbol decisions (below). The products of a
long code span four dumps, so the main lobe of the rate transform is about
500 Hz/s wide at T = 500 ms, and noise moves its peak by several bins more
often than the coherent residual transform does. The jobs run in
the order ``k`` ascending, then polarity 0 and 1. At ``NB = 1`` only
polarity 0 is run (see Bit signs).

Bit signs. For the bin under test, the block signs ``sigma_j`` of ``b0*`` are
formed again exactly as in the rate stage. The data signs are ``D_0 = +1``
and ``D_(j+1) = D_j sigma_j``. Sign selection fixes these only up to the
inversion of every second bit (a 25 Hz ambiguity at ``NB = 20``), so
polarity ``p`` uses ``D'_j = D_j (-1)^(p j)``.

At ``NB = 1`` every bit is one dump, so polarity 1 is polarity 0 with every
second dump inverted, and its spectrum is that of polarity 0 moved by
``Nf/2``. The two peaks are equal in exact arithmetic, and the rounding of the
block floating-point transform would pick one of them, often the alias 500 Hz
away. The unit therefore runs polarity 0 alone at ``NB = 1``. A record with a
data sign on every dump keeps its 500 Hz ambiguity either way.

Symbol decisions of a long code. A block of a long code holds only four
products, and a wrong block sign ``sigma_j`` inverts every later ``D_j``.
A long code therefore takes ``D_j`` from decisions of each symbol against a
decaying sum of the earlier decided symbols, after rate and Doppler wipe-off,
so that a wrong decision costs that symbol alone. The decisions are run
afresh for every residual job, for its bin ``k``, tap ``t*`` and edge
``b0*``, with ``L`` and ``J`` as in the transform input below and ``Wd =
min(L, Nf)``:

1. The angle ``a`` of ``C`` (the coherent sum of the bin from the rate
   stage, two 30-bit components) is formed in 2^-16 cycle by 14 vectoring
   steps. Start from ``(x, y, a) = (C_I, C_Q, 0)`` when ``C_I >= 0`` and
   from ``(-C_I, -C_Q, 2^15)`` otherwise. For ``i = 0 .. 13``, when ``y >=
   0`` set ``x' = x + (y >>> i)``, ``y' = y - (x >>> i)`` and ``a' = a +
   ATN[i]``, and otherwise ``x' = x - (y >>> i)``, ``y' = y + (x >>> i)``
   and ``a' = a - ATN[i]``. ``ATN[i] = round(2^16 atan(2^-i) / (2 pi))``
   (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1), ``x``
   and ``y`` fit 32 bits signed, and ``a`` is kept modulo 2^16.
2. ``a`` is the phase of four dumps at 2.5 dumps after the start of R(0),
   up to half a cycle (the sign of the first block), so the Doppler step
   per dump is known only up to 125 Hz. In 2^-32 cycle per dump, the base
   step at the window centre is ``w0 = ((a << 14) + ((q_k (2 b0* + L - 5))
   >>> 1)) mod 2^32``, and its aliases are ``w_s = (w0 + s 2^29) mod 2^32``
   for ``s = 0 .. 7``. For each ``s`` in that order, steps 3 and 4 are run
   with ``w_s`` and the symbol energy ``E_s = sum over j of Z_I(j)^2 +
   Z_Q(j)^2`` is formed (exact, below 2^45). The decisions use ``w =
   w_s*``, where ``s*`` is the first ``s`` with the largest ``E_s``.
3. For ``m = 0 .. Wd-1`` with ``n = b0* + m`` and ``v`` as in the transform
   input below, ``u = (((q_k v^2) >>> 3) + m w)[31:24]`` (``w_s`` in place
   of ``w`` in an energy pass), ``z_I = (R_I(n)
   Cs[u] + R_Q(n) Sn[u] + 2^14) >>> 15`` and ``z_Q = (R_Q(n) Cs[u] - R_I(n)
   Sn[u] + 2^14) >>> 15`` (17 bits signed).
4. Symbol ``j`` (``0 .. Wd/4 - 1``) sums its four dumps, ``Z(j) = z(4j) +
   z(4j+1) + z(4j+2) + z(4j+3)`` per component (19 bits signed).
5. In a last pass with ``w``, the reference starts at ``Y = Z(0)`` with
   ``D_0 = +1``. For ``j = 1 ..
   Wd/4 - 1``, ``D_j = +1`` when ``Z_I(j) Y_I + Z_Q(j) Y_Q >= 0`` and ``-1``
   otherwise, and then ``Y = Y - (Y >>> 2) + D_j Z(j)`` per component,
   held in 22 bits signed.

The residual transform of a long code then uses ``D'_j = D_j``, one sign per
symbol of four dumps. The decay of ``1 - 2^-2`` per symbol was chosen for
the earlier design with one 4 ms dump per symbol and has not been swept
again for the symbol sums. A step one alias off turns each dump by an
eighth of a cycle, which leaves 2.61/4 of the symbol amplitude (3.7 dB
less energy), and a step two aliases off cancels the symbol. The energy
therefore finds the step without the coarse Doppler, and the transform
keeps its span of 1,000 Hz. ``Y`` cannot overflow, because ``|Z| <= 2^18``
keeps it at or below ``2^20 + 4``.

The hardware forms ``u`` without a multiply per dump. It keeps the phase in
2^-35 cycle, starts it at ``q_k (L - 1)^2`` with the increment ``8 w - 4
q_k (L - 2)``, and after every dump adds the increment to the phase and
``8 q_k`` to the increment, both modulo 2^35. ``u`` is bits 34 to 27 of the
phase. A decision must be written before the projection of the next symbol
reads the reference, and one dump is taken every fifth cycle in every
pass (see Passes).

Residual transform input. The window holds ``L = J NB`` dumps from ``b0*``.
For ``m = 0 .. Nf-1``, with ``n = b0* + m`` and bit ``j = floor(m / NB)``:

- ``v = 2m + 1 - L`` and ``psi = (q_k v^2) >>> 3 mod 2^32`` (``q_k`` as in
  the rate stage, ``q_0 = 0`` in the terrestrial build),
- ``u = psi[31:24]``, ``y_I = R_I(n) Cs[u] + R_Q(n) Sn[u]``, ``y_Q = R_Q(n)
  Cs[u] - R_I(n) Sn[u]``,
- ``x(m) = D'_j sat_15((y + 2^16) >>> 17)`` per component when ``m < L``,
  and ``x(m) = 0`` otherwise.

This removes ``pi alpha (t - t_c)^2`` around the window centre ``t_c = (b0*
+ L/2) Ts``, so the residual tone is the Doppler at ``t_c`` and a rate error
does not bias it. The ``Nf`` bins span 1,000 Hz, so the coarse Doppler must
lie within 500 Hz of the signal, or the tone folds into the wrong bin. When ``Nf < L`` only the first ``Nf`` dumps are used, so
set ``Nf >= T``. The input energy is ``E_x = sum over m of x_I^2 + x_Q^2``.

The job is one forward transform of ``Nf`` points. Output ``X`` at natural
bin ``i`` with job exponent ``E`` gives ``Pw(i) = X_I^2 + X_Q^2`` and the
aligned power ``Pa(i) = min(Pw(i) * 4^E, 2^64 - 1)``. The job peak is the
largest ``Pa`` with the lowest ``i`` on ties. Its neighbours give the
quarter-bin step ``g = +1`` when ``Pw((i+1) mod Nf) > Pw((i-1) mod Nf)``,
``-1`` when smaller and 0 when equal.

Residual decision. The best job is the first one with the largest peak
``Pa*``. It fixes the rate bin ``k^``, the bin ``i^`` and step ``g^``. The
rate gets a quarter-bin step in the same way. When ``k^`` is neither the
first nor the last evaluated bin, ``h = +1`` when the largest peak of bin ``k^+1`` (over both
polarities) exceeds that of bin ``k^-1``, ``-1`` when it is smaller and 0
otherwise, and ``h = 0`` when ``k^`` is an end of the evaluated range. The
coherent peak falls off evenly on both sides of the true rate, so the larger
neighbour shows the side. Without the steps, truths near a bin boundary land
in the wrong half bin whenever the noise moves the peak by a little. The
residual test passes when ``Pa* * 256 >= FA_RES_THR * E_x`` of that job. For
an unnormalized transform ``E|X(i)|^2 = E_x`` under noise, so the chi-square
threshold with two degrees of freedom over ``6 Nf`` cells is ``ln(6 Nf /
Pfa)``. A long code runs ``9 Nf`` cells, and its statistics do not follow
the chi-square law (see Known limits). Residual statistic (record word 2, [63:48]): ``sat(Pa* * 2^8 >>
bitlen(E_x))`` to 16 bits.

Results
-------

A candidate passes when the rate test and the residual test pass. Let
``kf = i^`` for ``i^ < Nf/2`` and ``i^ - Nf`` otherwise, ``F`` the coarse
Doppler of the candidate (2^-8 Hz), and

- ``Dc = (a (2 b0* + L) 2147484 + 2^39) >>> 40``, the Doppler change from
  the start of R(0) to ``t_c`` in 2^-8 Hz,
- ``d0 = ((4 kf + g^) * 64000) >>> log2 Nf``, the residual offset in
  2^-8 Hz.

The results are then:

.. list-table::
   :header-rows: 1

   * - Value
     - Unit
     - Arithmetic
   * - Rate ``a``
     - 2^-16 Hz/s
     - ``a_k^ + h (STEP[NB0] >> 2)`` (0 in the terrestrial build)
   * - Record rate
     - 2^-8 Hz/s
     - ``(a + 128) >>> 8``
   * - Doppler at ``t_c``
     - 2^-8 Hz
     - ``Fc = F + d0``
   * - Doppler at R(0)
     - 2^-8 Hz
     - ``Fr = Fc - Dc``
   * - Bit edge
     - dumps
     - ``b0*`` (the edge from Dispatch for a long code)
   * - Code phase at R(0)
     - chip, 2^-32 chip
     - tap 0: chip ``(c0 - 1) mod len``, fraction 2^31. Tap 1: ``c0``, 0.
       Tap 2: chip ``c0``, fraction 2^31. ``c0`` is 0 for a C/A code and
       ``1023 q0`` for a long code (see Dispatch). The signal lies half a
       chip behind the replica when the early tap wins, as the handover
       step says.

Both products of ``Dc`` and ``d0`` are exact before the floor shift
(``2147484 = round(2^40 / 512000)``, the 2^-8 Hz per 2^-16 Hz/s over half a
1 ms dump). The bins of the result are:

.. list-table::
   :header-rows: 1

   * - Bin
     - Width
     - ``Nf = 1,024``, ``NB0 = 64``
   * - Residual (Doppler at ``t_c``)
     - ``1000 / Nf`` Hz, with quarter-bin steps ``g^``
     - 0.977 Hz
   * - Rate
     - ``1000 / NB0`` Hz/s (``STEP[NB0]`` in 2^-16 Hz/s), with quarter-bin
       steps ``h``
     - 15.625 Hz/s

The channel must run its fine-mode taps at -1/2, 0 and +1/2 chip. The early
tap reads the code half a chip before the prompt (``x - s1`` in
``itz_trk``), so when it wins the replica leads the signal by about half a
chip and the handover steps the code phase back by half a chip. A winning
late tap steps it forward. For a BOC code the taps take the
subcarrier as well (see Signal model). A BOC candidate reaches the fine
stage with a code error of at most 1/8 chip (half a sample at four samples
per chip), where the prompt gives at least 0.625 and the early and late taps
at most 1/2 in magnitude, so without noise the prompt wins. The
reference sample of every processed candidate is the first sample of
R(0).

Dispatch
--------

A candidate is popped once and held until it is started or retired. With the
fields of the candidate record (code offset ``n1``, coarse Doppler ``F``,
snapshot tag sample ``Ssnap`` and fine start sample ``Sf``):

- ``carr = (F * HZ_TO_NCO) >>> 16``, the carrier NCO frequency. The product
  of the signed 32-bit ``F`` and the unsigned 64-bit ``HZ_TO_NCO`` is exact
  (96 bits), the shift is an arithmetic shift (floor) and the low 64 bits
  are kept,
- ``cfreq = NOM_CODE_FREQ + ((carr * 713968589) >>> 40) mod 2^64`` (the
  carrier-aided code rate, ``713968589 = round(2^40 / 1540)``),
- ``phi = ((Sf - Ssnap) * cfreq) >>> 32 - n1 * I`` in 2^-32 chip, with
  ``Sf - Ssnap`` taken modulo 2^48 and ``I`` the ``SRCH_CODE_INC`` of the
  candidate,
- ``fst_code_chip = floor(phi / 2^32) mod len`` and ``fst_code_frac = phi mod
  2^32``, with ``len`` the code length of the candidate.

The code offset counts samples of the resampled stream, and one sample is
``I / 2^32`` chip (``1023 * 2^21`` at 2.048 Msps, ``1023 * 2^20`` at 4.096
Msps). The whole chips of ``phi`` are reduced modulo ``len`` after a bias of
``len * 2^16`` chips, which keeps them positive, by a restoring division of
one bit a cycle (50 cycles). The channel is started at ``fst_start = Sf``
with ``fst_carr_freq = carr``. Its first dump boundary is then the first code
epoch at or after ``Sf``. That first dump is partial and is discarded, unless
``phi`` is a whole number of periods (chip and fraction zero), in which case
``Sf`` is itself an epoch and the first dump is kept. R(0) is the first kept
dump.

A long code dumps at every quarter boundary (chips 0, 1,023, 2,046 and
3,069) in fine mode, so its first dump boundary is the first quarter
boundary at or after ``Sf``. Let ``c = fst_code_chip``, ``f =
fst_code_frac`` and ``q`` be 0, 1, 2 or 3 for ``c`` in ``[0, 1023)``,
``[1023, 2046)``, ``[2046, 3069)`` or ``[3069, 4092)``. The first dump is
kept when ``f = 0`` and ``c = 1023 q``, and discarded otherwise. R(0)
starts in quarter ``q0``, which is ``q`` when the first dump is kept and
``(q + 1) mod 4`` otherwise, so the symbol edge is ``b0 = (4 - q0) mod 4``
and the code phase of R(0) is chip ``c0 = 1023 q0``. For example ``c =
3000`` gives ``q0 = 3`` and ``b0 = 1``, ``c = 4091`` gives ``q0 = 0`` and
``b0 = 0``, and ``c = 1023`` with ``f = 0`` gives ``q0 = 1`` and ``b0 =
3``.

The fine start carries no code rate. The loop engine adds the carrier-aided
code rate itself, so the rate of the snapshot does not enter it, and the
tracking unit takes the code length and the BOC subcarrier from the slot.

A candidate is handed over when all of the following hold. Otherwise it is
retired with a not-handed-over record (status 5) that carries the
propagated code phase, and no channel is claimed.

.. list-table::
   :header-rows: 1

   * - Condition
     - Reason
   * - The code length is 1,023 or 4,092 chips
     - The rate and residual stages take 1 ms dumps of these two codes only
       (see R(n) buffer).
   * - A BOC candidate was searched with ``I <= 2^30``, four or more samples
       per chip
     - The coarse code phase is known to half a sample. At two samples per
       chip that is a quarter chip, where the BOC(1,1) correlation is no
       larger than at the -1/2 or +1/2 chip tap, so the fine taps cannot tell
       the main peak from a side peak.
   * - A sideband mode (1 to 3) is used only with a BOC slot
     - On a slot without a subcarrier the sideband offset moves the carrier,
       which the Doppler of the candidate does not include.

In sideband modes 1 to 3 the code phase and Doppler of a BOC candidate are
those of the signal itself, because the offset ``SB_ROT`` moves one sideband
onto the carrier without moving it in time.

A slot and a channel are needed. The unit claims a channel when a slot is
free, and repeats the claim every 64 cycles when none is granted.
``fst_valid`` is raised only while ``smp_count < Sf``. The test takes a
registered copy of ``smp_count`` against ``max(Sf - 3, 0)``, so the path
from the port has a stage of its own. When that copy reaches this value first, which
can be up to three samples before ``Sf``, the candidate is retired with a
late record, a claimed channel is returned, and ``fine_error`` pulses. When ``cfg_enable`` is low at
the pop, the candidate goes straight to the queue as a coarse-only record,
without a slot or a channel. Revokes are checked in the cycle after the grant,
so a channel that the host releases between its grant and its fine start is
not started, and the candidate ends with an aborted record.

Processing
----------

One engine processes the collected slots, one candidate at a time. It takes
the lowest-numbered full slot whenever it is idle. The engine is a single
sequencer that runs the passes of a candidate one after another on a small
set of shared resources. No pass overlaps another, so one multiplier serves
every pass in turn. The arithmetic is that of the sections above, and every
record and handover is bit-identical to the bit-accurate model.

.. list-table::
   :header-rows: 1

   * - Resource
     - Contents
     - Used by
   * - Multiplier
     - One signed 25 x 25 bit multiplier with an operand stage, a product
       stage, an adder stage that adds or subtracts two successive products
       and a rounding constant, and a result stage for shift and
       saturation. It takes one product a cycle and returns it four cycles
       later.
     - Differential products and noise squares, derotation, block dot
       products and cell statistics of the rate stage, derotation, energy and
       decisions of the symbol passes, derotation and input energy of the
       residual input, powers of the residual output
   * - Sequential multiplier
     - ``itz_facq_mul`` (64 x 64 bits). A product takes at most 133 cycles
       from its start to ``done`` (``scripts/run_tests.sh facq_mul``
       reports a latency of 132 cycles).
     - First bin of a bin range, rate test, residual test, setup of the
       symbol decisions of a bin, result conversion
   * - Sine table
     - One quarter-wave table (``itz_facq_sincos``)
     - Every derotation
   * - Work RAM
     - 540 words of ``d(n)``, 36 bits
     - Product pass writes, bin passes read
   * - Edge RAM
     - 32 words of 124 bits: the running sum ``NB`` products back (modulo
       32) and the coherent sum ``C`` of every edge ``b0``
     - Bin passes, at most two reads and two writes per product
   * - Sign RAM
     - 16 words of 32 bits
     - Data signs of the bin under test (C/A) or decided symbol signs (long
       code), read by the residual input
   * - Power RAM
     - Powers of the job in flight
     - Residual output and peak neighbours
   * - Peak RAM
     - The nine job peaks ``Pa*`` of the evaluated bins
     - Quarter-bin rate step ``h``

The dispatch keeps a sequential multiplier of its own, because it works on
the next candidate while the engine processes the present one.

Passes
~~~~~~

The multiplier takes a fixed number of issue slots per item of a pass. The
issue interval ``Tp`` of the bin passes is 6 cycles, and 8 cycles at ``NB =
1``, where the coherent sum of an edge must be written back before the dot
product of its next block is issued. With ``Np = T + NB - 1``, ``L = J NB``,
and ``Wd = min(L, Nf)``:

.. list-table::
   :header-rows: 1

   * - Pass
     - Runs
     - Products per item
     - Cycles
   * - Product pass
     - once per tap
     - 4 for ``p`` and 2 for ``d_I^2 + d_Q^2``
     - ``6 Np + 16``
   * - Bin pass
     - per tap and bin
     - 4 for the derotation and 2 for the dot product of the block that ends,
       then 6 per edge for ``M`` (three 15-bit partial products per
       component)
     - ``Tp Np + 6 NB + 16``, after a bin setup
   * - Bin setup
     - before a bin pass
     - ``a_k``, ``q_k`` and ``inc_k``. The first bin of a range takes three
       sequential products, the next bins add ``STEP[NB0]`` and its product
       by 1,099,512 and take ``NB q_k`` in two multiplier products.
     - 407 for the first bin, 12 for the next
   * - Re-stream
     - per residual bin
     - as the bin pass, without the statistics. It writes the sign RAM
       (C/A) or keeps ``C`` of ``b0*`` (long code). Two sequential
       products start the residual phase.
     - ``Tp Np + 282``
   * - Symbol decisions
     - nine per residual bin of a long code (eight energy passes and the
       decision pass)
     - 4 for the derotation of a dump, 2 per symbol for its energy or its
       dot product with ``Y``
     - ``5 Wd + 24``, after a setup of 552 cycles per bin
   * - Residual input
     - per job
     - 4 for the derotation and 2 for ``x_I^2 + x_Q^2`` of a sample ``m <
       L``, none for a zero sample
     - ``6 Wd + (Nf - Wd) + 16``
   * - Residual output
     - per job
     - 2 per bin for ``Pw``
     - ``2 Nf + 32``

The rate stage runs the product pass and then the bin passes of a tap, for
the taps 0, 1 and 2 in turn, and closes with the rate test. The residual
stage then runs, for each bin from ``k*-W`` to ``k*+W``, its re-stream, the
symbol decisions of a long code, and its jobs in the order of the Residual
stage section. The result conversion follows. Cells and jobs are therefore
visited in the order that the tie rules above assume.

The differential products read ``R(n)`` and ``R(n + NB)`` from the slot's
buffer in two reads, so no delay line of ``NB`` dumps is kept.

The residual input is issued in the input order of the FFT, where lane
``l`` of beat ``n`` holds sample ``m = n + l Nf/4``. The residual phase
``psi`` is formed without a multiplier, with one recursion per lane, each
kept modulo 2^35. With ``P = q_k (1 - L)`` from the sequential multiplier
and ``Nf = 2^s``, lane ``l`` starts at

``psi_l = q_k (L - 1)^2 + l P 2^s + l^2 q_k 2^(2s-2)``

with the increment ``4 (P + q_k) + l q_k 2^(s+1)``, and after each of its
samples adds the increment to the phase and ``8 q_k`` to the increment.
Both start values take shifts and adds only, because ``l^2`` is 0, 1, 4 or
9. ``u`` is bits 34 to 27 of the lane's phase, and every lane gives ``q_k
v^2`` with ``v = 2m + 1 - L`` exactly. ``python3 dv/tb/facq/schedule.py``
checks the four recursions against the direct product for every ``Nf``
from 64 to 1,024.

FFT jobs
~~~~~~~~

The engine requests a residual job when its re-stream and symbol decisions
are done, and streams the input as the multiplier forms it. The coarse search
keeps priority at job boundaries, and a waiting fine job is granted after at
most four search jobs, so a fine job waits at most five search jobs of
28,744 cycles (16,384 points, ``make unit U=fft``). The engine holds the FFT
for ``H = 6 Wd + (Nf - Wd) + 48 + F(Nf) + 2 Nf`` cycles. ``F(Nf)`` is the
job time of ``make unit U=fft``, 80 cycles at 64 points, and the 2,048-point
figure of 3,134 cycles is taken for the sizes that it does not list. That is 6,354 cycles for the jobs of
``top:e2e_search_fine`` (``T = 20``, ``NB = 1``, ``Nf = 1,024``) and 8,754
cycles at ``T = 500`` and ``Nf = 1,024``. The target search of
``top:e2e_search_fine``, with the residual jobs of eight candidates on the
FFT, must finish within 2,000,000 cycles (``SRCH_CYCLES``).

Cycles per candidate
~~~~~~~~~~~~~~~~~~~~

With ``Nr`` the residual bins (3, or 9 for a long code), ``G`` the jobs (6, 3
at ``NB = 1``, 9 for a long code), ``Tp`` the issue interval and ``NB0``
after the limits of Notation (0 in the terrestrial build), the worst case
per candidate is

``Tc = 3 (6 Np + 16) + 3 (407 + 12 NB0) + 3 (NB0 + 1) (Tp Np + 6 NB + 16) +
274 + 407 + 12 (Nr - 1) + Nr (Tp Np + 282) + Sd + G (H + 143,720) + 1,064``

where ``Sd = Nr (552 + 9 (5 Wd + 24))`` for a long code and 0 otherwise, and
``143,720 = 5 x 28,744`` is the FFT wait of one job. The engine keeps up
when eight candidates that complete in the same cycle are all processed
within the record time of ``D = T + 2 NB - 1`` dumps of 1 ms, that is ``8 Tc
<= 425,000 D``. ``python3 dv/tb/facq/schedule.py`` evaluates the formula,
here at ``NB0 = 64``:

.. list-table::
   :header-rows: 1

   * - Record
     - ``Tc`` (cycles)
     - Of which FFT waits
     - ``8 Tc``
     - ``425,000 D``
   * - C/A, ``T = 20``, ``NB = 20``, ``Nf = 64``
     - 944,582
     - 862,320
     - 7,556,656
     - 25,075,000
   * - C/A, ``T = 500``, ``NB = 20``, ``Nf = 1,024``
     - 1,573,466
     - 862,320
     - 12,587,728
     - 229,075,000
   * - Long code, ``T = 500``, ``Nf = 1,024``
     - 2,222,156
     - 1,293,480
     - 17,777,248
     - 215,475,000
   * - Long code, ``T = 20``, ``Nf = 64``
     - 1,356,590
     - 1,293,480
     - 10,852,720
     - 11,475,000

The script also sweeps every ``T`` from 20 to 500, every ``NB`` and every
``Nf`` from 64 to 1,024 at ``NB0 = 64``. For slots of one code the largest
share of the record time is 0.983, for eight long-code candidates at ``T =
20`` and ``Nf = 1,024``, and most of it is FFT waiting.

``FA_CFG`` is common to all slots, so C/A slots run at the ``NB`` of the
register and long-code slots at ``NB = 4``, with the same ``T`` and ``Nf``.
A slot that the engine frees first is full again one record time later,
and the engine must have finished the seven others by then. For a mix the
rule is therefore ``Tc + 7 max(Tc_C/A, Tc_long) <= 425,000 D``, with ``Tc``
and ``D`` of the candidate in the freed slot. The script sweeps this rule as
well. It fails in 36 settings, all C/A candidates at ``T`` from 20 to 23 ms
and a register ``NB`` of 1 to 3, with a largest share of 1.161 at ``T =
20``, ``NB = 1`` and ``Nf = 1,024``. There the next C/A record waits for the
engine (see Known limits).

Release and abort
~~~~~~~~~~~~~~~~~

A revoke or stop of the slot being processed raises its cancel. The
sequencer samples the cancel before it issues each item, so a pass issues
no item and no read of the slot buffer after the cycle that follows the
cancel. The items in flight drain through the multiplier for 16 cycles, and
their results are discarded, so no RAM write of the cancelled candidate
lands after the drain. A sequential product in flight runs to its ``done``
(at most 133 cycles) and is discarded.

A requested job keeps ``fft_job_valid`` and its fields until
``fft_job_ready``, also after a cancel, because a client never withdraws a
request (see FFT clients in the internal interfaces document). The job is
granted in the cycle of ``fft_job_valid`` and ``fft_job_ready``. The engine
ends a granted job with one ``fft_job_abort`` pulse and sends no further
input. It latches ``fft_done`` of its job whenever it comes, so a ``done``
in the cycle of the abort, or before it, also ends the wait. Only then is the aborted record queued and the slot
freed, so no read of the cancelled candidate reaches the buffer of a new
candidate in the same slot. A release of a slot that is still collecting or
waiting for the engine does not involve the engine (see Aborts).

Handover
--------

On pass, ``ho_*`` is sent with ``ho_pass = 1`` and the fields below. The
channel stays with fine acquisition in the track mode. On fail, ``ho_*`` is
sent with ``ho_pass = 0`` and the other fields zero, the record is queued,
and the channel is returned with the tag of its claim. The return does not
wait for the loop engine to stop the channel. The owner tag makes a return
after a host release harmless, and a later stop of the failed use is dropped
as described in Aborts.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``ho_ref_sample``
     - First sample of R(0)
   * - ``ho_carr_freq``
     - ``(Fr * HZ_TO_NCO) >>> 16``, exact product, floor, low 64 bits, in
       2^-64 cycle per sample
   * - ``ho_carr_rate``
     - ``X2 = ((((rate * HZ_TO_NCO) >>> 16) * NOM_CODE_FREQ) >>> 64)``,
       then ``(X2 * 1074791) >>> 40``, 2^-64 cycle per sample squared
       (``rate`` in 2^-8 Hz/s, ``1074791 = round(2^40 / 1.023e6)``)
   * - ``ho_carr_phase``
     - 0 (the loop engine keeps the channel's carrier phase)
   * - ``ho_code_step``
     - Code phase step of the best tap, two's complement in 2^-24 chip:
       ``-2^23`` early, 0 prompt, ``+2^23`` late
   * - ``ho_bit_edge``
     - ``b0*`` (the edge from Dispatch for a long code)

The fields are computed alike for both codes. For a long code the loop
engine applies the handover at the first quarter boundary after it that
falls on a code epoch, so the channel switches from 1 ms fine dumps to 4 ms
track dumps there (``itz_loop`` unit document). The secondary code phase is
not resolved here, because the symbol decisions take up the secondary chips
together with the data.

Records
-------

Every candidate writes one handover record (type 0x05) in the layout of the
interface specification. The records wait in an eight-entry queue. A full
queue holds the unit and a full acquisition ring holds the queue, so nothing
is lost.

.. list-table::
   :header-rows: 1

   * - Status
     - When
     - Fields that are set
   * - 0 pass
     - both tests pass
     - all
   * - 1 fail
     - a test fails
     - all, with the values of the best cell and job reached
   * - 2 late
     - ``Sf`` passed before the start
     - identity, channel when one was claimed (63 otherwise), ``Sf``,
       propagated code phase, coarse Doppler
   * - 3 aborted
     - revoke or stop of the channel before the handover
     - identity, channel, ``Sf``, propagated code phase, coarse Doppler
   * - 4 coarse only
     - ``cfg_enable`` low at the pop
     - identity, ``Sf``, propagated code phase, coarse Doppler
   * - 5 not handed over
     - a condition of Dispatch fails
     - identity, ``Sf``, propagated code phase, coarse Doppler

The identity fields are the search id, hypothesis, code slot and the
sequence number, which counts the candidates of one search id from zero.
The channel field is 63 when no channel was held. The reference sample is
``Sf`` for late, aborted, coarse-only and not-handed-over records.

Aborts
------

A ``revoke_valid`` or a ``stop_valid`` naming the channel of a slot after
its start ends the candidate with an aborted record. A revoked channel is
not returned (the host has freed it), and a stopped one is. A full slot
that waits for the engine is closed at once and is never processed. This
holds also when the release comes in the cycle in which the idle engine
would take the slot, because the engine then takes the next full slot or
none. The engine stops a slot that it is processing as described in Release
and abort.

When the engine has finished a candidate, the unit sends ``ho_*`` and then
queues the record, which can wait for a free queue entry. From one cycle
before ``ho_valid`` rises, a release no longer changes the candidate. Its
record keeps the result, a revoked channel is not returned, and a stop of a
channel that has been handed over as a pass is ignored.

A channel can still be running its previous use when it is claimed again,
and the stop of that use can arrive after the fine start. The tracking unit
starts a channel only after its previous use has stopped, so the slot takes
stops and dumps of its channel only once ``chan_active`` of the channel has
been low and then high again since the slot opened. Stops and dumps before
that belong to the previous use and are dropped. The same rule keeps the
stop of a failed candidate from aborting a later candidate on the same
channel.

Known limits
------------

- Code lengths other than 1,023 and 4,092 chips are retired with status 5.
- The products show the bit edge only where the product sign B_k B_(k+1)
  changes from one bit to the next. With T below 2 NB only the bits next to
  the edge take part, so the edge is found only when B_(k-1) differs from
  B_(k+1) and B_k from B_(k+2). Otherwise any b0 can win, and the record can
  fail or carry a Doppler up to 1/(2 NB Ts) off.
- The statistics of a long code do not follow the chi-square law. Sign
  selection over ``J = T/4`` blocks raises the noise-only rate statistic
  with ``J``, and the decided symbol signs make noise partly coherent in
  the residual transform. Set both thresholds of a long code from
  noise-only runs of the model at the ``T`` in use.
- The fine-mode carrier NCO runs without a rate, so the Doppler moves by
  ``alpha T`` over the record (250 Hz at 500 Hz/s and T = 500 ms), and a 1
  ms dump loses the factor ``sinc(f Ts)`` of its amplitude, 0.9 dB at 250 Hz
  and 1.5 dB at 312 Hz.
- The terrestrial build takes the rate as zero. Its record Doppler is then
  the Doppler at ``t_c`` (``Dc = 0``), and a long code keeps ``pi alpha (t -
  t_c)^2`` of the signal in its symbol decisions and its transform, so its
  record holds only while ``|alpha| T / 2`` stays well below the 125 Hz of a
  symbol alias (about 25 Hz, T = 100 ms at 400 Hz/s).
- BOC candidates searched at two samples per chip are retired with status 5.
- The FFT wait of the schedule takes search jobs of at most 28,744 cycles,
  the 16,384-point job of ``make unit U=fft`` without output backpressure. A
  coarse search that holds its output longer lengthens every fine wait.
- A channel whose fine start never reaches the tracking unit sends no dump,
  and its slot waits for a revoke.
- With C/A and long-code candidates together, the engine does not keep up
  in 36 settings of ``T`` from 20 to 23 ms with a register ``NB`` of 1 to 3
  (Cycles per candidate). The nine FFT waits of a long code take most of its
  time.

Thresholds of a long code
-------------------------

The chi-square thresholds do not hold for a 4,092-chip code. Noise-only
records of the bit-accurate model (NB0 = 64) pass both fine tests at those
thresholds far more often than predicted, and the excess grows with ``T``:

.. list-table::
   :header-rows: 1

   * - T
     - Noise passes
     - Predicted
     - Command
   * - 20 ms
     - 0 of 10,000
     - 10
     - ``python3 dv/model/targets/fine_trials.py --boc --noise 20 --trials 10000``
   * - 100 ms
     - 156 of 1,000
     - 1
     - ``python3 dv/model/targets/fine_trials.py --boc --noise 100 --trials 1000 --seed 5``
   * - 500 ms
     - 200 of 200
     - 0.2
     - ``python3 dv/model/targets/fine_trials.py --boc --noise 500 --trials 200``

The ``facq`` cases at T = 100 and 500 ms therefore set their thresholds just
above the largest noise-only statistics of 3,000 and 1,200 model runs
(rate and residual 22 and 25 at T = 100 ms, 64 and 66 at T = 500 ms). At
those values the model gives:

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Command
   * - noise, T = 100 ms
     - 0 of 1,000 pass
     - ``fine_trials.py --boc --noise 100 --trials 1000 --seed 21 --thresholds 5632 6400``
   * - noise, T = 500 ms
     - 0 of 1,200 pass
     - ``fine_trials.py --boc --noise 500 --trials 400 --thresholds 16384 16896``, seeds 11 to 13
   * - the 200 BOC target trials
     - 195 of 200 right, as at the chi-square values
     - ``fine_trials.py --boc --thresholds 16384 16896``

No threshold has been derived for other settings. When you use a long code
at another ``T`` or ``NB0``, run the noise-only trials of the model at that
setting and set both thresholds above the largest statistic.

Verification
------------

The unit testbench (``dv/tb/facq``) drives the unit with dumps from the signal
model above (``dv/tb/facq/gen_vectors.py``, fixed seed) and the FFT engine of
the project (client ``f``). It models the channel owner, the loop engine
(fine starts, stops after a failed handover, host release after a pass), the
tracking unit's ``chan_active`` bits (a channel starts only after its
previous use has stopped, and a host release stops the channel 20 cycles
later) and the acquisition ring with random backpressure. Expected values are the truth
values of the model and, for the dispatch arithmetic, the model's
``dispatch``, which the generator checks against an independent Python
evaluation of the formulas in Dispatch. Both builds are instantiated, and the
terrestrial case runs on the build with ``HIGH_DYNAMIC = 0``. The bound
assertions of ``dv/sva/itz_facq_sva.sv`` and ``dv/sva/itz_facq_sign_sva.sv``
(read port sharing and read spacing of the symbol decisions) are active in
every run. Among them, a requested FFT job must keep ``fft_job_valid`` and
its fields until ``fft_job_ready`` (``job_hold``), and ``fft_job_abort``
must stay low while ``fft_job_valid`` is high (``abort_after_grant``), so
no abort is sent for a job that waits or is granted in the same cycle.

``make unit U=facq`` runs the first 6 of the 200 target trials, 6 more
trials drawn with a fixed seed, and every corner case. Add ``+trials=200`` to
the simulation command to run all 200 trials, for example
``build/facq/obj/Vtb_itz_facq +vec_dir=build/facq +trials=200`` after ``make
unit U=facq``.

The same test runs at the layout size of two fine slots with
``BUILD=build/slots2 RTL_DEFINES=ITZ_FA_SLOTS=2 scripts/run_tests.sh facq``.
``RTL_DEFINES`` takes a list of macros for the testbench build, and the
separate ``BUILD`` folder keeps that build apart from the full-size one. It
is not part of CI. At two slots every case up to ``boc_rate_bins`` passes.
The eight-slot groups (``slots8_*``) then fail, because they hold eight
candidates on eight channels at once, so six of them end late and the
testbench stops while it waits for eight held dumps.

The sequential multiplier that the dispatch and the result conversion share
(``itz_facq_mul``) has a testbench of its own (``dv/tb/facq_mul``), which you
run with ``scripts/run_tests.sh facq_mul``. It multiplies every pair of 35
corner operands (zero, one, minus one, the largest magnitudes and powers of
two of both signs), 20,000 pairs of mixed widths from a fixed random
sequence and 100 more pairs with each start in the cycle of the previous
``done``. Every product is compared with the signed product of the
simulator, and every product must take the same number of cycles.

Model comparison. The generator runs the bit-accurate model
(``dv/model/itz_model/facq.py``) on the 12 trials above, on every processed
corner-case candidate and on every trial of the 4,092-chip cases. The testbench compares the status, bit edge, both statistics, code
phase, Doppler and rate of each record, and ``ho_carr_freq``,
``ho_carr_rate``, ``ho_code_step``, ``ho_bit_edge`` and ``ho_ref_sample`` of
each pass, bit for bit. A difference fails the test. The model includes the
quarter-bin rate step ``h`` and the 64-bit ``HZ_TO_NCO``, and the generator
writes its rate and Doppler unchanged. The generator also evaluates the
handover values from the formulas in Handover and stops when they differ
from the model's own.

.. list-table::
   :header-rows: 1

   * - Case
     - Settings
     - Check
   * - ``target_200``
     - 30 dB-Hz, T = 500 ms, NB = 20, NB0 = 64, Nf = 1,024
     - Pass record, bit edge, rate within half a rate bin, Doppler at
       ``t_c`` within half a residual bin. At least 95% of the trials.
   * - ``between_sparse_bins``
     - residual +250 Hz and -250 Hz
     - as the target, every trial
   * - ``edge_first_last``
     - b0 = 0 and 19
     - as the target, every trial
   * - ``no_transition``
     - constant data
     - rate and Doppler (the edge is not observable)
   * - ``rate_limits``
     - +500 Hz/s and -500 Hz/s
     - as the target, every trial
   * - ``nb_1``, ``nb_20``
     - NB = 1 (40 dB-Hz, constant data), NB = 20 (35 dB-Hz)
     - as the target
   * - ``t_20``, ``t_100``
     - T = 20 ms (one block of 20 products), T = 100 ms
     - edge and Doppler. The rate is printed but not checked, because a
       short record cannot resolve 15.625 Hz/s bins.
   * - ``code_error``
     - code error 0.2 chip, 33 dB-Hz
     - as the target
   * - ``terrestrial``
     - terrestrial build, rate zero
     - as the target
   * - ``revoke_collect``
     - host release after 150 dumps
     - one aborted record
   * - ``more_than_slots``
     - 11 candidates at once, start 20,000 samples ahead
     - one record each, at least one late record
   * - ``coarse_only``
     - ``cfg_enable`` low
     - status 4 with the propagated code phase and the coarse Doppler
   * - ``abort_processing``
     - revoke 3,000 cycles into the rate stage, stop 200 cycles after an
       FFT job is accepted, then a normal candidate
     - aborted records, exactly one ``fft_job_abort``, and a model match
       for the third candidate
   * - ``rate_8184``
     - 8.184 Msps (``HZ_TO_NCO`` above 2^48), 35 dB-Hz, two candidates
     - fine start values against the Dispatch formulas, records and
       handovers against the model
   * - ``ca_4096``
     - C/A candidates of a 4.096 Msps search, 35 dB-Hz
     - fine start values, records and handovers against the model
   * - ``boc_4096``
     - BOC candidates of a 4.096 Msps search, sideband modes 0 and 3
     - as ``ca_4096``
   * - ``not_handed_over``
     - BOC at 2.048 Msps, a 2,046-chip code, a sideband mode on a C/A slot
     - status 5, channel 63, propagated code phase against the model
   * - ``boc_target_200``
     - 4,092-chip BOC code, 4.096 Msps, 30 dB-Hz, T = 500 ms, NB0 = 64, Nf =
       1,024, 25-chip secondary code at a random phase, a random data sign
       on every symbol, symbol edge from the random code phase of the fine
       start, rate within 500 Hz/s, Doppler at R(0) within 250 Hz of the
       coarse Doppler, the first 12 of 200 trials (``+trials=200`` for all)
     - records and handovers against the model, symbol edge, rate within
       half a rate bin and Doppler at ``t_c`` within half a residual bin in
       at least 95% of the trials
   * - ``boc_rate_limits``
     - as ``boc_target_200`` at +500 and -500 Hz/s
     - model, and the truth criterion in every trial
   * - ``boc_t_20``, ``boc_t_100``
     - T = 20 ms (Nf = 64, 45 dB-Hz), T = 100 ms (Nf = 128, 36 dB-Hz)
     - model, edge and Doppler. The rate is printed but not checked, as in
       ``t_20`` and ``t_100``
   * - ``boc_terrestrial``
     - as ``boc_target_200`` at rate 0 on the terrestrial build
     - model, and the truth criterion in every trial
   * - ``boc_4092``
     - as ``boc_target_200`` on a pilot, the first 8 of 100 trials
       (``+boc_trials=100`` for all)
     - model, and the count of correct trials at or above the binomial
       floor (below)
   * - ``boc_4092_data``
     - random data, +450 and -450 Hz/s, and a code error of -1/2 chip at
       33 dB-Hz, where the late tap wins
     - model, and the truth criterion in every trial
   * - ``boc_4092_36``
     - 36 dB-Hz, random data, 4 trials
     - model, and the truth criterion in every trial
   * - ``boc_4092_abort``
     - 36 dB-Hz, a stop of the channel in the first cycle of the symbol
       decisions, then a normal candidate
     - aborted record, then a pass whose record and handover match the
       model
   * - ``boc_alias``, ``boc_alias_edge``
     - 36 dB-Hz with the Doppler at R(0) +90 and -160 Hz off the coarse
       value, and T = 100 ms at 40 dB-Hz with +62.5 and -62.5 Hz, 16 trials
     - model, and for ``boc_alias`` the truth criterion in every trial
   * - ``boc_rate_bins``
     - one trial at 138.2 Hz/s whose best rate-stage bin lies 4.2 bins from
       the truth
     - model, and the truth criterion
   * - ``ca_outer_tap``
     - C/A code errors of -0.45 and +0.45 chip at 36 dB-Hz, where an outer
       tap wins
     - model, and the record code phase against the truth
   * - ``stale_stop``
     - pass, host release whose stop arrives 3,000 cycles later, a second
       candidate on the same channel before that stop
     - the second candidate passes on the released channel
   * - ``fail_loop_busy``
     - two failing candidates, the loop engine stops a failed channel only
       20,000 cycles after its handover
     - fail records, each channel returned within 5,000 cycles of its
       record, the second candidate on the returned channel
   * - ``revoke_at_grant``
     - host release in the cycle after the grant, then a normal candidate
     - aborted record, no fine start on the released channel, then a pass
   * - ``nb_1_alias``
     - NB = 1, 42 dB-Hz, constant data, two candidates drawn from a seed of
       their own, where running both polarities picks the 500 Hz alias
     - as the target, and records and handovers against the model
   * - ``revoke_at_pick``
     - T = 20 ms, host release in the cycle in which the slot first reads
       full and the idle engine would take it, then a candidate with constant
       data at 45 dB-Hz
     - exactly one aborted record and no processing of the released slot,
       then a pass against the model
   * - ``abort_at_done``
     - T = 20 ms, eight candidates at 50 dB-Hz, stopped 1 to 8 cycles after
       the last output beat of their first residual job, which places the
       stops from one cycle before that job's ``fft_done`` to six after it
     - exactly one aborted record each, no wait for a second ``fft_done``
   * - ``abort_at_grant``
     - T = 20 ms, search jobs on client ``a``, 16 candidates at 50 dB-Hz
       whose channel is stopped (the first eight) or released by the host
       (the next eight) from 4 cycles before to 3 cycles after the grant of
       their first residual job, one offset each, then a candidate at 45
       dB-Hz. The cancel is counted from an output beat of the last search
       job ahead of the grant, and its offset is measured at the ports.
     - exactly one aborted record each, the measured offset equal to the
       planned one, exactly one ``fft_job_abort`` for the cancelled job, its
       ``fft_done`` before the record, the next fine job served to its
       ``fft_done``, a stopped channel returned and a released one not, the
       last candidate against the model, a case watchdog of 10,000,000
       cycles
   * - ``release_at_handover``
     - T = 20 ms, the acquisition ring holds the record port from the start
       of each run until 20,000 cycles after its handover, eight
       not-handed-over candidates fill the record queue, and a passing
       candidate (45 dB-Hz) meets a host release. The same candidate runs
       eight times. The first run measures the cycles from its last dump to
       ``ho_valid``, and the seven others are released from 3 cycles before
       ``ho_valid`` to 3 cycles after it.
     - record queue at 8 at the release and at ``ho_valid``, exactly one
       record for each candidate. A release from one cycle before
       ``ho_valid`` on leaves the pass record and the handover equal to the
       model, at the measured offset. An earlier release gives an aborted
       record and no handover. The revoked channel is never returned. The
       case watchdog is 10,000,000 cycles.

The cases below run their candidates as one group. Every candidate is
pushed at once, and the testbench holds the last dump of each channel until
every channel of the group holds its own. It then sends the held dumps in
consecutive cycles, because the port takes one dump a cycle. Each group
prints ``MEASURE facq_cycles_per_candidate_<case>``, the largest count of
cycles from the cycle in which the unit takes a candidate's last dump to the
cycle in which the ring takes its record, and ``MEASURE
facq_cycles_total_<case>``, from the first of the held dumps to the last
record. Every record must arrive before its slot could have collected the
next one, ``T + 2 NB - 1`` dumps of 1 ms (425,000 cycles each). When
Processing above states a worst case in cycles per candidate, the generator
stops until that figure is entered in ``STATED_WORST_CYCLES`` of
``gen_vectors.py``, and the ``slots*`` cases then check it as well. A
stopped channel must come back on ``return_*`` with the tag of its claim
within 5,000 cycles of its record, and a revoked one must not.

In the cases marked "search", a stand-in coarse search on client ``a`` of
the FFT engine requests 16,384-point jobs back to back while the case runs,
the largest job of the search. The testbench counts the search jobs granted
while a fine job waits and requires at least one and at most four. Every
search job must deliver its 4,096 output beats, ``out_last`` on the last,
and then its ``done``, and every granted search job must end.

.. list-table::
   :header-rows: 1

   * - Case
     - Settings
     - Check
   * - ``slots8_t20``, ``slots8_t20_search``
     - the same eight candidates as ``t_20`` (45 dB-Hz), without and with
       search jobs
     - records and handovers against the model (the truth is printed,
       because T = 20 ms resolves neither the rate nor, without a data
       transition, the edge), latency
   * - ``slots8_t500``, ``slots8_t500_search``
     - the same eight candidates as ``target_200`` at 35 dB-Hz, without
       and with search jobs
     - model, the truth criterion in every trial, latency
   * - ``slots8_boc``, ``slots8_boc_search``
     - the same eight candidates as ``boc_4092_36``, without and with
       search jobs
     - model, the truth criterion in every trial, latency
   * - ``slots_mixed_code``
     - a 4,092-chip candidate (36 dB-Hz) between two C/A candidates (40
       dB-Hz), T = 500 ms with the thresholds of ``boc_target_200``
     - model, the truth criterion in every trial, latency
   * - ``revoke_rate_pass``, ``stop_rate_pass``
     - three candidates as ``slots8_t500``, host
       release or stop of the first channel 3,000 cycles after its last
       dump (rate stage)
     - aborted record, no ``fft_job_abort``, the other two against the model
       and the truth
   * - ``revoke_residual_pass``, ``stop_residual_pass``
     - as above, release or stop 200 cycles after the first FFT job is
       accepted
     - aborted record, exactly one ``fft_job_abort``, the other two as
       above
   * - ``revoke_fft_wait``, ``stop_fft_wait``
     - as above with search jobs, release or stop after the first fine job
       has waited 100 cycles behind a granted search job
     - aborted record, exactly one ``fft_job_abort`` for the fine job that
       waited, which is granted after the cancel and ends with ``fft_done``
       before the record, the other two as above
   * - ``slots8_revoke``
     - as ``slots8_t20``, the fourth candidate's last dump sent last and its
       host release in the same cycle
     - aborted record, the other seven against the model

A 4,092-chip code at 30 dB-Hz misses a few trials by the method itself, so
``boc_4092`` is checked against the success rate of the model rather than
against a fixed share. The generator runs the bit-accurate model on 1,000
trials of the same signal model drawn from a seed of their own, writes the
count of correct trials to ``boc_4092_rate.txt`` beside the vectors, and the
testbench computes the floor from it, the smallest count whose lower
binomial tail stays within 1%. A missing or unreadable count stops the test.
A 4,092-chip candidate that is not processed (status 2 to 5) is an error.
``dv/tb/facq/boc_expectation.py`` gives the figures of the model and of the
method in double precision.

``dv/tb/facq/check_boc_taps.py`` runs the tracking lane model on a
noise-free 4,092-chip BOC(1,1) signal at 16.368 Msps with the fine-start
spacing, once with a dump every code period (65,472 samples) and once with
a dump every quarter period (16,368 samples), as in fine mode. It checks the
dump spacing and, relative to the prompt, -1/2 on the taps at -1/2 and +1/2
chip and 0 at -1 and +1 chip, within 0.02 for whole periods and within
0.05 and 0.1 for quarter periods, whose 1,023 chips of a random code leave a
larger spread.

``scripts/run_tests.sh facq`` passes every case, with 346 of 346 compared
records and handovers equal to the model. Figures of the 4,092-chip target:

.. list-table::
   :header-rows: 1

   * - Run
     - Correct trials
   * - ``python3 dv/model/targets/fine_trials.py --boc`` (bit-accurate
       model, 200 trials, Doppler at R(0) within 250 Hz)
     - 195 of 200, double precision 196
   * - same, ``--trials 2000 --seed 7``
     - 1,940 of 2,000
   * - ``python3 dv/tb/facq/boc_expectation.py
       build/facq/boc_target_200/facq_cases.txt --case boc_target_200``
       (the 200 trials of ``boc_target_200``, bit-accurate model)
     - 192 of 200, double precision 194
   * - ``boc_4092`` fresh trials of the generator (``boc_4092_rate.txt``)
     - 976 of 1,000

In the default run every compared 4,092-chip candidate passes, so no fail
record of a 4,092-chip code is compared with the model. Late and aborted records and the rate-stage cells other than
the best one are not compared. Noise-only trials, the false-alarm
rate and threshold settings against the chi-square prediction are not run
here.
