Reference models
================

The reference models are a Python package, ``dv/model/itz_model``, written
from the interface specification and the unit documents only. They need
Python 3.11, NumPy and SciPy. The bit-accurate models use exact ``int64``
arithmetic and follow the documented equations step by step, so a testbench
can compare RTL outputs with them bit for bit. The floating-point model in
``stats.py`` gives the detection and false-alarm predictions that the
bit-accurate models are measured against.

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
     - Implements
   * - ``siggen.py``
     - C/A codes by PRN and from a G2 initial state, memory codes,
       sine-BOC(1,1), carrier Doppler and Doppler rate, carrier-aided code
       Doppler, data bits, secondary codes, complex noise at a given C/N0,
       IF offset, 2-, 3- and 4-bit quantization at 8.184 to 32.736 Msps
     - Port ``fe_i``/``fe_q`` format of the interface specification
   * - ``fe.py``
     - Wipe-off table, IF wipe-off, requantization, ring word packing
     - Front-end arithmetic
   * - ``rsmp.py``
     - Sideband NCO, rate NCO accumulate-and-dump, requantization, snapshot
       capture start and tag
     - Resampler arithmetic
   * - ``fft.py``
     - Twiddle tables, passes, block floating point, bin order, input and
       output beat streams
     - FFT arithmetic
   * - ``cacq.py``
     - Code and signal spectra, correlation, accumulation, detection,
       deduplication, candidate records and the search register writes
     - Coarse search arithmetic
   * - ``rn.py``
     - Early, prompt and late dumps of a channel in fine mode, with the
       C/A or the BOC(1,1) correlation, and the symbol signs of a 4,092-chip
       code
     - Signal model of the ``itz_facq`` unit document
   * - ``facq.py``
     - Requantization, rate stage, residual stage, results, dispatch code
       phase, handover values and records
     - ``itz_facq`` unit document
   * - ``stats.py``
     - Chi-square thresholds, Pd through ``ncx2.sf``, weighted sums of
       pieces, mean acquisition time, binomial intervals
     - Detection statistics of the two reference papers

Using the models
----------------

Put ``dv/model`` on the Python path and import the module you need. The FFT
testbench uses the following call, where ``x`` holds ``batch * N`` rows of
``[I, Q]`` in natural order:

.. code-block:: python

   from itz_model import fft
   positions, bins, exponent = fft.fft_job(x, log2n, inverse=False, batch=1)
   beats = fft.output_beats(positions, bins, exponent, log2n, batch=1)

``positions`` is the memory content after the last pass, ``bins[i]`` is
``t*N + rho(i)``, and the true transform is ``positions * 2**exponent``. The
call raises ``ValueError`` when an input reaches ``2^14`` in magnitude.
``fft.fft_many`` runs many independent jobs at once, each with its own
exponent, and ``fft.pack_lanes`` and ``fft.pack_index`` give the 144-bit beat
and the 56-bit ``out_index`` words.

The coarse search takes the snapshot, the slot contents and a dictionary of
register fields in lower case:

.. code-block:: python

   from itz_model import cacq
   result = cacq.coarse_search(snapshot_iq, code_chips, code_len, boc, cfg)
   for candidate in result["candidates"]:
       print(hex(candidate["packed"]))

``result["planes"]`` gives ``v1``, ``n1``, ``v2``, ``sum``, ``e_a`` and
``detected`` per hypothesis. ``cacq.register_writes(cfg)`` returns the APB
writes of the search, with the go write last.

Fine acquisition takes the kept dumps of one candidate, shape ``(3, D, 2)``
with taps early, prompt and late:

.. code-block:: python

   from itz_model import facq
   result = facq.fine_acquisition(dumps, fa_cfg, rate_thr, res_thr, coarse_doppler, high_dynamic=True)

Run every self-test from ``dv/model`` with ``python3 -m itz_model``. Each
bit-accurate module is checked against a literal per-sample or per-butterfly
reading of its equations, and against a double-precision form of the same
algorithm where one exists.

Top-level vectors
-----------------

``dv/model/gen_top_acq.py <out_dir> [--rate 8.184e6|32.736e6] [--seed N]``
writes a C/A scenario with one or two PRNs at 45 dB-Hz and a Doppler within
10 kHz, and the expected results.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``samples.hex``
     - One input sample per line, ``i q`` in hex
   * - ``setup.apb``, ``capture.apb``, ``search.apb``
     - APB writes, ``addr data`` in hex. Setup enables the front end last and
       leaves fine acquisition disabled.
   * - ``snapshot.hex``
     - Expected snapshot words, word 0 first
   * - ``candidates.hex``
     - Expected 384-bit candidate records in queue order
   * - ``acq_records.hex``
     - Expected coarse-only handover records in ring order
   * - ``truth.json``
     - Signal parameters, snapshot tag and every plane result

The expected snapshot assumes that the go write of ``capture.apb`` lands
before the first resampler dump, which holds when the testbench issues it
with the first input samples. Use ``--go-sample`` when your testbench writes
it later.

Target runs
-----------

Each run prints its progress and a ``MEASURE`` line, and exits non-zero when
the requirement is not met. ``--quick`` is the CI mode.

Noise-only false alarms (``targets/false_alarm.py``). T = 20 ms is read as 20
noncoherent blocks of 1 ms, N = 2,048 at 2.048 Msps, one piece and one
hypothesis. The snapshot is Gaussian noise of 2 LSB per rail rounded to four
bits. A false alarm is a detected plane. The threshold is the 8.8 value, rounded
up, that gives a plane false-alarm probability of 10^-3 for 2,048 cells with
40 degrees of freedom, and the prediction is recomputed for the rounded
value. The run passes when the count lies in the central 99% binomial
interval of that prediction. The full mode has 10,000 trials and the quick
mode 500.

Detection statistics (``targets/detection.py``). For every sweep point the
floating-point model runs the same scenario in double precision without
noise (no quantization, exact wipe-off, the same accumulate-and-dump
pattern) to get the noncentrality of every job and the signal part of the
plane mean. Pd is then the probability that the weighted sum of the jobs at
the true peak exceeds the threshold times the plane mean. The Monte Carlo
runs the whole bit-accurate chain (generator, front end, resampler, coarse
search) at the C/N0 where the float Pd is 0.5 and 0.9. A trial counts as
detected when the plane is detected with ``n1`` within one cell of the true
peak. The loss is the difference between that C/N0 and the C/N0 at which the
float model gives the measured Pd, and it must not exceed 0.5 dB. The full
mode has 200 trials per level and the quick mode 40 trials at Pd = 0.5 on two
points.

.. list-table::
   :header-rows: 1

   * - Point
     - Signal
     - Search
   * - ``ca_N2048_K20_p1_r8``, ``_r32``
     - C/A, 8.184 or 32.736 Msps
     - N = 2,048, K = 20, full band
   * - ``boc_N16384_K4_p1_r8``, ``_r32``
     - BOC(1,1), 4,092-chip memory code
     - N = 16,384 at 4.096 Msps, K = 4 (snapshot limit), full band
   * - ``boc_N16384_K4_width2``, ``_width4``
     - as above
     - two or four equal-width pieces
   * - ``boc_N16384_K4_power2``, ``_power4``
     - as above
     - two or four equal-power pieces
   * - ``boc_N16384_K4_single``, ``_dual``
     - as above
     - BPSK-like single (mode 1) or dual (mode 3) sideband

The fine-stage points (T of 20, 100 and 500 ms, N_B of 1 and 20) are printed
as NOT RUN. The sign selection of the rate stage has no closed-form
chi-square law, and no floating-point prediction of it is implemented yet.
``--leave-out-fine`` lists them and lets the coarse points decide the result.

Fine trials (``targets/fine_trials.py``). 200 trials of the high-dynamic
build on model R(n) at 30 dB-Hz, T = 500 ms, N_B = 20, N_B0 = 64, N_f = 512,
a random rate within 500 Hz/s, a Doppler within 250 Hz (half of the 500 Hz
coarse step of M_f = T), and a random bit edge and data. The code error is
zero unless you give ``--code-error``. A trial is correct when the bit edge
is right, the rate is within half a rate bin and the Doppler at the window
centre is within half a residual bin. Misses are printed. The thresholds are
the chi-square values of the unit document for a false-alarm probability of
10^-3. The quick mode has 20 trials.

With ``--boc`` the trials run on the quarter-period dumps of a 4,092-chip
BOC(1,1) code instead. Each trial draws a rate within 500 Hz/s, a Doppler at
R(0) within 250 Hz of the coarse Doppler as the C/A trials do
(``--boc-offset`` changes it), a symbol edge from 0 to 3 (a random code phase at the fine start), a random
phase of the 25-chip secondary code and a random data sign per symbol. The
tap gains follow the BOC(1,1) correlation (-1/2, 1, -1/2) and the noise of
the taps is correlated in the same way. The thresholds are the chi-square
values over ``3 (NB0 + 1)`` rate cells and ``9 Nf`` residual cells. The
script runs the bit-accurate model and the double-precision model on the
same dumps and prints both counts. ``--thresholds`` sets the two register
values instead, and ``--noise T_MS`` runs noise-only records at that T and
counts those that pass both tests.

Results
-------

The commands below run from ``dv/model/targets``. ``--round-product``
evaluates rounding of the spectrum product shift (``+2^20`` before
``>> 21``), which is a proposed change and not the specification. The loss
figures are the larger of the two Pd levels, with a statistical spread of
about 0.1 dB (one sigma) at 200 trials.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Requirement
     - Result
     - Command
   * - False alarms, specification
     - 3 to 19 of 10,000
     - 8,762 (8,757 at code offset 0), fails
     - ``false_alarm.py --round-product``
   * - False alarms, rounded product
     - 3 to 19 of 10,000
     - 12, inside
     - ``false_alarm.py --round-product``
   * - False alarms, specification, quick
     - 0 to 2 of 500
     - 439, fails
     - ``false_alarm.py --quick``
   * - Detection loss, specification
     - 0.5 dB
     - 3.9, 3.8, 3.9, not measurable and 2.8 dB at the first five points
       of the table above, fails
     - ``detection.py --leave-out-fine`` (stopped after five points)
   * - Detection loss, rounded product
     - 0.5 dB
     - 0.13 (C/A, 8.184), 0.33 (C/A, 32.736), 0.19 and 0.48 (BOC full band,
       8.184 and 32.736), 0.13 and 0.06 (two and four equal-width pieces),
       0.13 and 0.05 (two and four equal-power pieces), 0.19 (single
       sideband), 0.10 dB (dual sideband)
     - ``detection.py --leave-out-fine --round-product``
   * - Detection loss, specification, quick
     - 0.5 dB
     - not measurable (C/A), 3.33 dB (BOC), fails
     - ``detection.py --quick --leave-out-fine``
   * - Fine trials
     - 95% of 200
     - 192 (96.0%), 200 passed both tests
     - ``fine_trials.py``
   * - Fine trials, code error within 0.25 chip
     - none (not in the requirement)
     - 180 (90.0%)
     - ``fine_trials.py --code-error 0.25``
   * - Fine trials, quick
     - 95% of 20
     - 19 (95%)
     - ``fine_trials.py --quick``
   * - Fine trials, 4,092-chip BOC(1,1)
     - 95% of 200
     - 195 (97.5%), 200 passed both tests, 196 in double precision
     - ``fine_trials.py --boc``
   * - Fine trials, 4,092-chip BOC(1,1), 2,000 trials
     - none (not in the requirement)
     - 1,940 (97.0%), 1,943 in double precision
     - ``fine_trials.py --boc --trials 2000 --seed 7``
   * - Fine trials, 4,092-chip BOC(1,1), Doppler within 31.25 Hz
     - none (not in the requirement)
     - 195 (97.5%), 194 in double precision
     - ``fine_trials.py --boc --boc-offset 31.25``
   * - Fine trials, 4,092-chip BOC(1,1), quick
     - 95% of 20
     - 19 (95%)
     - ``fine_trials.py --boc --quick``
   * - Fine trials, 4,092-chip BOC(1,1), thresholds 64 and 66
     - 95% of 200
     - 195 (97.5%), 196 in double precision
     - ``fine_trials.py --boc --thresholds 16384 16896``
   * - Fine noise trials, 4,092-chip BOC(1,1), chi-square thresholds
     - none (no false-alarm target for the fine stage)
     - 0 of 10,000 at T = 20 ms, 156 of 1,000 at T = 100 ms, 200 of 200 at
       T = 500 ms pass both tests
     - ``fine_trials.py --boc --noise 20 --trials 10000``, ``--noise 100
       --trials 1000 --seed 5``, ``--noise 500 --trials 200``
   * - Fine noise trials, 4,092-chip BOC(1,1), thresholds 64 and 66
     - none
     - 0 of 1,200 at T = 500 ms
     - ``fine_trials.py --boc --noise 500 --trials 400 --seed 11``, seeds 11
       to 13, ``--thresholds 16384 16896``

Readings of the specification
-----------------------------

Where the text leaves a choice open, the models take the reading below.

- Every coarse-search IFFT is its own FFT job with its own exponent. The
  jobs of a plane are accumulated block by block, then mask by mask, and
  the sideband offsets innermost (``+SB_ROT`` before ``-SB_ROT`` in mode 3).
- A mask with ``lo > hi`` keeps no bin. A piece cannot wrap through bin
  zero.
- ``v2`` is zero when no cell lies outside the dedup window.
- ``d_h`` and the Doppler in Hz wrap at 32 bits.
- A plane cell that would exceed 32 bits saturates at ``2^32 - 1``, as in
  the design. No search reaches it (see the ``itz_cacq`` unit document), so
  only the self-test exercises the rule. An IFFT input of ``2^14`` or more
  raises ``ValueError``, which never occurred in the runs above.
- The rate NCO and the sideband NCO of the resampler start at zero when the
  front end is enabled.
- ``CODE_GEN[9:0]`` holds G2 stage ``k+1`` in bit ``k``.
- The Doppler field of a pass or fail handover record holds ``Fr``, the
  Doppler at R(0). When the rate test fails, ``Fr`` is formed from the
  coarse Doppler and the best rate bin.
- The 16-bit rate and residual statistics saturate at ``0xFFFF``.

Known issues
------------

- The floor of the spectrum product shift (``>> 21``) gives every masked bin
  a bias of about -0.4 LSB. The IFFT turns it into a spike at code offset 0
  of several times the noise mean, so noise-only planes are detected at
  offset 0, and weak signals lose their peak to it. The false-alarm and
  detection runs fail under the specification for this reason. Rounding the
  product (``--round-product``) removes the spike.
- ``HZ_TO_NCO`` cannot hold ``2^72 / fs`` below about 16.8 Msps. The
  vectors for 8.184 Msps write the value truncated to 48 bits, so their
  propagated code phase is exact to the arithmetic but not to the signal.

Fine-stage detection statistics
-------------------------------

``facq_float.py`` is the double-precision model of fine acquisition. It
runs the method of the ``itz_facq`` unit document on complex ``float64``
dumps without any fixed-point step: differential products, the rate
transform over ``NB0 + 1`` bins at exactly ``-500 + k 1000 / NB0`` Hz/s,
sign selection against the unquantized running sum, the residual transform
of both data sequences with an exact chirp and a plain FFT, the quarter-bin
steps ``g`` and ``h``, and both tests as ratios against the noise estimate
and the input energy. Jobs whose peaks differ by less than one part in 10^9
are taken as equal, so the first of them wins as in exact arithmetic. You
call it on a batch of dumps, shape ``(batch, 3, D)``:

.. code-block:: python

   from itz_model import facq_float
   results = facq_float.fine_acquisition(dumps, t, nb, nb0, log2_nf, rate_thr / 256, res_thr / 256, high_dynamic=True)

For a 4,092-chip code you pass the symbol edge of each candidate with
``edges=[b0, ...]``. The model then takes ``NB = 4``, evaluates the rate
cells at that edge alone, runs nine rate bins of polarity 0 and takes the
data signs from symbol decisions in double precision: the Doppler step is
the angle of ``C`` over four dumps with the rate term of the unit document,
moved by the one of eight 125 Hz steps whose symbol sums hold the most
energy, and every symbol sum of four wiped dumps is decided against a
reference that decays by 3/4 per symbol.

``detection.py`` runs every fine point in both builds. Each trial draws a
Doppler within 250 Hz, a rate within 500 Hz/s (zero in the terrestrial
build), a bit edge and random data, and ``rn.py`` makes the R(n) of the
trial with the same noise at every C/N0. The double-precision model gets the
complex dumps and the bit-accurate model the same dumps scaled by 4,096 and
rounded. A trial is detected when the candidate passes, the bit edge is
right, the rate lies within half a rate bin and the Doppler at the window
centre lies within half a residual bin. The rate of both models includes the
quarter-bin step ``h``. The rate is not checked at ``T = 20``, where
the record cannot resolve it. An edge counts as right when
its noise-free blocks are as coherent as those of the true edge (a record
whose product signs never change cannot show the edge), and the Doppler is
then compared at the centre of its own window. ``NB = 1`` runs with constant
data, because a data sign on every dump makes the two polarities the same
tone 500 Hz apart.

.. list-table::
   :header-rows: 1

   * - Point
     - T
     - NB
     - NB0
     - Nf
   * - ``fine_T20_NB1``, ``fine_T20_NB20``
     - 20 ms
     - 1, 20
     - 1
     - 64
   * - ``fine_T100_NB1``, ``fine_T100_NB20``
     - 100 ms
     - 1, 20
     - 8
     - 128
   * - ``fine_T500_NB1``, ``fine_T500_NB20``
     - 500 ms
     - 1, 20
     - 64
     - 512

Every point runs as ``_hd`` and ``_terr``. The rate threshold is the larger
of ``ln(K / 10^-3)`` and the 99% point of the largest noise-only rate
statistic of the double-precision model (1,000 noise-only records), because
sign selection raises the noise-only statistic far above the chi-square
value at ``NB = 1``. The residual threshold is ``ln(6 Nf / 10^-3)``. Both are
rounded up to the 8.8 register value and given to both models.

The double-precision model first finds the C/N0 of Pd 0.5 and 0.9 by
bisection on 100 trials. Both models then run 200 trials at five levels
from 1 dB below the first to 1 dB above the second, a normal-CDF curve is
fitted to the detections of each model, and the loss is the difference of
the fitted C/N0 at each Pd. A point fails when a loss exceeds 0.5 dB or when
a fitted crossing lies more than 1 dB outside the levels.

When the double-precision model stays below Pd 0.9 up to 70 dB-Hz, the curves
level off, and the run compares them below their ceilings. It locates the
C/N0 of 90 % of the double-precision Pd at 70 dB-Hz, sweeps seven levels from
1 dB below Pd 0.5 to 3 dB above that C/N0, and fits ``Pd = top * Phi((C/N0 -
mu) / s)`` to each model. The losses are taken at Pd 0.5 and at 90 % of the
lower fitted ceiling. The point also fails when the bit-accurate Pd over the
top three levels lies more than three sigma below the double-precision Pd. The printed spread is the
binomial spread of both estimates, which overstates the spread of a
difference on shared R(n).

``--quick`` takes the thresholds from 100 noise-only records, runs 40
trials at three levels around Pd 0.5 and leaves out
``fine_T500_NB1_hd`` and ``fine_T500_NB20_hd``, whose bit-accurate trials
take more than a second each. ``--leave-out-fine`` still leaves out every
fine point, and ``--leave-out-coarse`` runs the fine points alone.

The figures below come from ``detection.py --leave-out-coarse --only
<point>`` in the full mode, run from ``dv/model/targets``. Each loss is the
bit-accurate C/N0 minus the double-precision C/N0 at the same Pd, and the
requirement is 0.5 dB.

.. list-table::
   :header-rows: 1

   * - Point
     - Pd 0.5, double precision
     - Loss at Pd 0.5
     - Loss at Pd 0.9, or below the ceiling
     - Result
   * - ``fine_T20_NB1_hd``
     - 35.02 dB-Hz
     - -0.02 dB
     - +0.06 dB
     - passes
   * - ``fine_T20_NB1_terr``
     - 35.21 dB-Hz
     - +0.05 dB
     - +0.07 dB
     - passes
   * - ``fine_T20_NB20_hd``
     - 35.95 dB-Hz
     - -0.03 dB
     - +0.05 dB (at Pd 0.63)
     - passes
   * - ``fine_T20_NB20_terr``
     - 35.13 dB-Hz
     - +0.01 dB
     - +0.03 dB (at Pd 0.64)
     - passes
   * - ``fine_T100_NB1_hd``
     - 36.28 dB-Hz
     - +0.05 dB
     - +0.29 dB
     - passes
   * - ``fine_T100_NB1_terr``
     - 34.39 dB-Hz
     - +0.02 dB
     - -0.02 dB
     - passes
   * - ``fine_T100_NB20_hd``
     - 29.69 dB-Hz
     - -0.03 dB
     - +0.09 dB
     - passes
   * - ``fine_T100_NB20_terr``
     - 28.50 dB-Hz
     - +0.00 dB
     - +0.00 dB
     - passes
   * - ``fine_T500_NB1_hd``
     - 37.20 dB-Hz
     - -0.04 dB
     - -0.02 dB
     - passes
   * - ``fine_T500_NB1_terr``
     - 35.74 dB-Hz
     - +0.03 dB
     - +0.07 dB
     - passes
   * - ``fine_T500_NB20_hd``
     - 26.45 dB-Hz
     - -0.01 dB
     - +0.01 dB
     - passes
   * - ``fine_T500_NB20_terr``
     - 25.54 dB-Hz
     - +0.02 dB
     - +0.02 dB
     - passes

The binomial spread of a loss is 0.2 to 0.4 dB (one sigma) at most points
and 0.7 to 1.0 dB at ``fine_T100_NB20_hd`` and ``fine_T20_NB20``, whose Pd
curves are shallow, so 200 trials resolve the 0.5 dB limit only roughly. In
``detection.py --quick`` every fine point run lies within 0.13 dB.

Notes on the fine stage:

- At ``NB = 1`` the polarity-1 job is the polarity-0 spectrum moved by
  ``Nf / 2``. Both models run polarity 0 alone there, because the rounding
  of the block floating-point transform used to decide between the two equal
  peaks and often took the 500 Hz alias (9 of 40 trials of
  ``fine_T500_NB1_hd`` at 37.27 dB-Hz). The ``nb_1_alias`` case of the
  ``facq`` unit test holds two such trials.
- At ``T = 100`` and ``NB = 1`` adjacent rate bins can differ by less than
  the step of a coherent sum shifted right by 6 bits, so a statistic formed
  from the shifted sum picked its rate bin from rounding (+0.88 dB at Pd 0.9
  at ``fine_T100_NB1_hd``). The statistic is now formed from the whole sum.
- At ``T = 20`` and ``NB = 20`` there is one block, and data whose product
  signs do not change hide the edge. A wrong edge puts a data transition
  inside the residual window, so the Doppler is wrong as well. Both models
  level off at a Pd of about 0.7, so the run compares them below their
  ceilings (see above).
- At ``NB = 1`` with a data sign on every dump, the Doppler has an
  ambiguity of 500 Hz in both models. The runs use constant data there.
