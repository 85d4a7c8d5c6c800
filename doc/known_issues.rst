Known issues
============

Each line names a failing or missing check, a missed target, a feature not
yet built or a weakness, with its reason. A test listed here stays in the
suite. Where it prints ``KNOWN``, the run reports it and does not fail.

Features not built
------------------

- BOC candidates searched at fewer than four samples per chip are retired
  with status 5, because at two samples per chip the coarse code phase is
  known only to a quarter chip, where the BOC(1,1) correlation is no larger
  than at the -1/2 and +1/2 chip fine taps.
- The fine statistics of a 4,092-chip code do not follow the chi-square
  law, because sign selection over T/4 blocks of four products and the
  decided symbol signs make noise partly coherent. Its thresholds must be
  set from noise-only runs of the bit-accurate model at the T in use, and
  no false-alarm figure of a 4,092-chip code has been measured.
- Noise-only records of a 4,092-chip code (NB0 = 64, the bit-accurate
  model) pass both fine tests at the chi-square thresholds in 0 of 10,000
  at T = 20 ms, 156 of 1,000 at T = 100 ms and 200 of 200 at T = 500 ms,
  against 10, 1 and 0.2 predicted (``python3 dv/model/targets/fine_trials.py
  --boc --noise 20 --trials 10000``, ``--noise 100 --trials 1000 --seed 5``
  and ``--noise 500 --trials 200``). The ``facq`` cases at T = 100 and 500
  ms therefore set thresholds just above the largest noise-only statistics
  of 3,000 and 1,200 model runs (22 and 25, 64 and 66), at which noise
  passed 0 of 1,000 (``--noise 100 --trials 1000 --seed 21 --thresholds
  5632 6400``) and 0 of 1,200 (``--noise 500 --trials 400 --thresholds
  16384 16896``, seeds 11 to 13) and the 200 BOC trials stay at 195
  (``--thresholds 16384 16896``). No threshold has been derived for other
  settings, and the top-level BOC cases keep the chi-square values (T = 20
  ms in CI, T = 100 ms with NB0 = 8 in the long cases of ``make test-long``
  and ``boc_mem_r8``, which no noise run covers).
- The time-shared schedule of ``itz_facq`` (its unit document, Processing)
  is not built, so the RTL still runs the dedicated multipliers of the rate,
  symbol and residual stages and stays at 179,364 generic gates at eight
  slots (the Yosys count of ``doc/units/timing.rst``, Reduced sizes).
- Until the schedule is built, the ``itz_facq`` engine samples a cancel
  between passes, not before each item, so a bin pass at T = 500 ms and NB
  = 1 runs on for about 2,000 cycles after a release (a reading of
  ``itz_facq_engine.v``, no test bounds it, design review S7).
- The reduced ``itz_facq`` run ``red_facq_after`` has 112 ps of WC setup
  slack against 352 ps before the slot and stage changes, on one-cycle
  products that the change does not touch, and the cause is not known.
- No top-level case holds the acquisition ring full while the host releases
  a channel that has just been handed over. Only the ``facq`` unit case
  ``release_at_handover`` covers that order (design review S5).

Targets and tests not met
-------------------------

- ``top_terr:boc_mem_r32`` (``make test-long``) has not finished on the
  epochs placed after the loop settles (240.7 and 244.7 ms after the
  collection, about 144 million cycles), because one run takes close to
  three hours on this machine.
- ``top:boc_mem_r32``, ``top_terr:boc_mem_r8``,
  ``top:boc_rate_pos_long`` and ``top_terr:boc_rate_pos_long`` (``make
  test-long``) have not been run with the new epochs and the derived Doppler
  bound, because each takes 20 million cycles or more
  (``top:boc_rate_neg_long``, ``top_terr:boc_rate_neg_long`` and
  ``top:boc_mem_r8`` pass).
- The CI cases that reach a fine handover cannot be made much shorter,
  because a fine record takes at least T + 2 N_B - 1 dumps of 1 ms (T of
  20 ms or more) and the testbench strobes a sample every 12 cycles. The
  memory-code cases ``top:boc_rate_pos``, ``top_terr:boc_rate_pos`` and
  ``top:boc_rate_neg`` collect 27 dumps at 8.184 Msps after a 4 ms snapshot
  (3.84 to 4.23 million cycles, 367 to 428 CPU seconds with coverage), longer
  than the 5 minutes per case that CI aims at (``COVERAGE=1
  scripts/run_tests.sh top:boc_rate_pos top_terr:boc_rate_pos
  top:boc_rate_neg``). ``top:boc_rate_pos`` and ``top:boc_rate_neg`` now
  run on the cover-point build, whose time for these cases has not been
  measured. ``top:boc_ca_r32_short`` collects 21 dumps at 32.736 Msps,
  which alone is 8.25 million cycles of its 9.44 million (917 CPU seconds
  with coverage), and runs in ``make test-long``. Its CI twin
  ``top:boc_ca_r8_short`` collects the same 21 dumps at 8.184 Msps and
  stays under the aim (2,428,468 cycles, 247 CPU seconds with coverage,
  ``COVERAGE=1 scripts/run_tests.sh top:boc_ca_r8_short``).
- The slack of the same logic varies by up to about 300 ps between
  synthesis runs (the ``itz_facq`` intake path moved between -58 and +251
  ps), so a unit figure is not a bound.
- ``make synth`` has not been timed on an idle machine. On the final RTL
  the high-dynamic units took 1,132 s of wall time three at a time beside a
  layout and other jobs (load average 17 to 22), 2,147 CPU seconds in all and
  1,879 of them in ABC. The longest unit (``itz_trk``, 546 CPU seconds)
  bounds a run on idle cores at about 20 minutes, which is an estimate. Four
  units changed after that run and were synthesized again by the same target.
  The unit netlists are not optimized across unit boundaries, which gives
  about 7 % more cells than a flat run.
- ``itz_meas``, ``itz_fe``, ``itz_code`` and ``itz_sync`` pass their
  layouts (``make pnr U=<unit>``, ``doc/units/timing.rst``, Layout results),
  each with at most 10 ps of hold slack at BC, because hold repair stops at
  its 5 ps margin and the routed wires take part of it. ``itz_sync`` routed
  in a resumed run: its detailed router was started again on the
  global-routing database of the run whose clock tree stage passed.
  ``itz_code`` and ``itz_fe`` take the macro clock drivers, which no routed
  layout of the other units has used. ``itz_sync`` and the reduced
  ``itz_trk`` keep the stock tree, because there the drivers cost 448 and
  134 hold buffers.
- ``make pnr U=rsmp`` fails hold at BC by 20.7 ps on the write data of the
  snapshot RAM, because the routed wires took about 40 ps of the 20 ps hold
  margin that repair left at those pins. That run and the ``itz_fe`` layout
  are of the RTL before the shared wipe-off mixer ``itz_wipe_mix``, which
  holds the same registers as the stages it replaced.
- ``itz_trk`` is laid out at one lane and four channels with a dump FIFO of
  two records (``make pnr U=trk``), so the multiplexers between lanes are not
  in its layout.
- ``itz_facq`` is not laid out, because it stays past 40,000 cells at two
  fine slots (190,803 cells, ``REDUCED=1 scripts/synth.sh itz_facq
  rtl/facq/facq.f "" red_facq_after``) and has no sub-module list in
  ``syn/config.mk``. Its time-shared schedule, which would bring its area
  down, is specified but not built.
- ``make pnr U=fft/itz_fft_mem`` (3,654 cells with 16 macros) has no result
  yet, because its run had not ended when this tree was committed.
- These layout entries have not been run, because the layouts run one at a
  time (about 30,000 cells an hour on the build machine) and the time went
  to the entries above (cell counts from hierarchical synthesis,
  ``doc/units/timing.rst``, Sub-modules):

  - ``make pnr U=fft/itz_fifo``, 12,662 cells, which is also the input FIFO
    of ``itz_cacq``.
  - ``make pnr U=cacq/itz_cacq_prod_feed``, 37,071 cells.
  - ``make pnr U=cacq/itz_cacq_accum``, 32,491 cells with 8 macros.
  - ``make pnr U=cacq/itz_cacq_seq``, 18,301 cells.
  - ``make pnr U=cacq/itz_cacq_peak``, 11,093 cells.
  - ``make pnr U=cacq/itz_cacq_snap_feed``, 8,053 cells.
  - ``make pnr U=cacq/itz_cacq_code_feed``, 6,831 cells.
  - ``make pnr U=cacq/itz_cacq_stage``, 4,394 cells with its register files.
  - ``make pnr U=cacq/itz_cacq_spectrum``, 1,745 cells with 8 macros.
  - ``make pnr U=cacq/itz_cacq_queue``, a 16 x 384 register file queue.
  - ``make pnr U=loop/itz_loop_filter``, 21,206 cells.
  - ``make pnr U=loop/itz_loop_datapath``, 24,353 cells.
  - ``make pnr U=loop/itz_loop_command``, 8,975 cells.
  - ``make pnr U=loop/itz_loop_context``, 4,864 cells with its macro.
  - ``make pnr U=host/itz_host_dma``, 23,866 cells.
  - ``make pnr U=host/itz_host_glob``, 13,769 cells.
  - ``make pnr U=host/itz_host_chan``, 11,638 cells with its macros.
  - ``make pnr U=host/itz_host_own``, 5,020 cells.
  - ``make pnr U=host/itz_host_obs``, 965 cells.
  - ``make pnr U=host/itz_host_irq``, the interrupt logic.

- The logic that a unit top holds itself is in no layout entry, because a
  sub-module layout covers only the modules below the top: 620 cells of
  ``itz_fft``, 3,762 of ``itz_cacq`` (with the candidate queue logic and the
  descriptor FIFO), 865 of ``itz_host`` and 15,238 of ``itz_loop``, whose
  ``itz_loop_engine`` and ``itz_loop_update`` stay past 40,000 cells with the
  modules below them.
- A sub-module layout times every port against the 30 % and 5 % external
  delays of a unit port, although its neighbours are mostly other
  sub-modules of the same unit, so a path between two sub-modules without a
  register between them is timed against less of the period than it has.
  ``itz_fft_dp`` keeps only 17.2 ps of WC setup slack in its layout, on the
  ``twiddle`` input into the butterfly products, which in the unit comes
  straight from the registers of ``itz_fft_twiddle``.
- The port delays of ``syn/constraint.sdc`` refer to the clock pin of one
  flip-flop of the unit (the first in name order), which stands for the
  flip-flops of the neighbouring units. The skew between that flip-flop
  and the others of the unit is not modelled apart from the 50 ps clock
  uncertainty, and the choice of flip-flop can move the hold repair at the
  ports by that skew.
- The stale-stop, failed-return and 4.096 Msps handover cases are tested in
  the ``facq`` unit test only. At the top level, ``top:obs_fine_abort``
  releases a claimed fine channel before its fine start and during fine mode
  and hands the channel to a later candidate. Whether the stop of the
  released use reaches fine acquisition after the new claim cannot be seen
  at the ports, so the stale-stop ordering is not shown there.
- The ``facq`` case ``boc_4092`` (4,092-chip BOC on quarter-period dumps,
  30 dB-Hz, T = 500 ms, rate within 500 Hz/s, Doppler within 250 Hz) is
  right in 99 of 100 trials (``+boc_trials=100``), and the bit-accurate
  model misses the same one. The model is right in 976 of 1,000 fresh
  trials (``boc_4092_rate.txt`` of the generator). Every record of those
  100 trials passes, so no fail record of a 4,092-chip code is compared with
  the model there. ``boc_4092_abort`` stops the channel in the first cycle
  of the symbol decisions but does not check that the cancel reaches the
  engine before the decisions end.
- The BOC and C/A end-to-end cases at 32.736 Msps (``boc_mem_r32``,
  ``boc_ca_r32``, 60 to 80 million cycles each, more than two hours each)
  are not in CI but in ``make test-long``, as is ``top:boc_ca_r32_short``,
  which goes through search, fine acquisition (T = 20 ms, one block) and
  the handover at 32.736 Msps and checks track mode 6 ms later. In CI a fine
  handover runs at 8.184 Msps only (``top:boc_ca_r8_short``,
  ``top:e2e_ca_short`` and the BOC rate cases), and the 32.736 Msps front
  end and resampler run in ``top:acq_r32``, ``top:track_lock_r32`` and
  ``top:load``. Fine acquisition and the handover at that rate, and lock
  and the records after them, are therefore checked only before a
  release. In ``make test-long`` on the final tree ``top:boc_ca_r32`` and
  ``top_terr:boc_ca_r32`` pass (PLL lock 13.0 and 11.0 ms after the
  collection, 64.3 million cycles). ``top:boc_mem_r32`` passed on its former epochs (PLL lock 41.0 ms), and
  ``top_terr:boc_mem_r32`` has not finished on its new epochs (item above).
  In CI a handover from the early tap is followed
  up to track mode (``boc_ca_r8_short``), not to lock. A coarse candidate
  of the model
  once lay 1.08 samples from the true code phase, more than the half sample
  that fine acquisition assumes, and the test moved the code epoch rather
  than follow it up.
- The terrestrial BOC end-to-end cases settle on the whole signal rate,
  which their handover takes as zero, so their epochs come 224 to 244 ms
  after the collection, against 112 to 120 ms in the high-dynamic build.
- The terrestrial ``boc_mem_r8`` has the least lock margin of the BOC
  cases, because its last run locked 60.1 ms after the collection where the
  model predicted 56 ms.
- ``top:track_boc_lock`` (``make test-long``) and its CI twin
  ``top:track_boc_lock_short`` start their BOC(1,1) channel from the host
  with a 1/8-chip code error, not from a fine handover. The twin ends 14 ms
  after the start, before ``1 / B_p`` (67 ms), so in CI the BOC(1,1)
  records are compared with the truth within the continuity bounds only. The fine handover of a
  4,092-chip code is run end to end, with PLL lock and two epochs, by
  ``top:boc_mem_r8`` in ``make test-long``. In CI the BOC(1,1) chain of a
  4,092-chip code runs through search, fine acquisition and the handover
  to track mode in ``top:boc_rate_pos`` and ``top:boc_rate_neg``, without
  PLL lock or an epoch, so in CI the tracking after a BOC handover is not
  compared with the truth.
- Navigation symbols are checked at 8.184 Msps only. The C/N0 field of the
  records is checked against the loop model in the ``loop`` unit test
  (``cn0`` group), in ``top:track_lock_latch`` of ``make test-long`` (44 to
  51 dB-Hz for 47 to 50 dB-Hz once the first window ends) and in its CI twin
  ``top:track_lock_latch_short`` (41 to 49 dB-Hz from 8-dump windows). The
  other top-level cases print it. In ``make test-long``
  ``top:track_boc_lock`` reads 37 and then 43 dB-Hz for 48 dB-Hz, and
  ``top:track_lock_r8`` 46 to 51 dB-Hz for 47 to 50 dB-Hz. In CI
  ``top:track_boc_lock_short`` reads 33 dB-Hz from its first 4-dump window,
  13 ms after the start with the code still 0.11 chip off (the loop model
  reads the same).
- ``top:track_cn0_35`` sets PLL lock threshold 0.3 and lock filter shift 3,
  because at 35 dB-Hz the 0.5 threshold of the other cases drops lock, and
  its seed is one whose lock holds at both epochs in the loop model (the 0.3
  threshold dropped lock in two of six seeds). At 35 dB-Hz the C/N0 field
  reads 33 dB-Hz.
- Four top-level cases of CI run longer than the 5 minutes per case that
  CI aims at. In the CI run of ``0f07d0f`` (``.ci/run``, 8 cores) they took
  1,242 CPU seconds (``top_terr:e2e_ca_short``), 891
  (``top+points:e2e_ca_short``), 467 (``top+points:e2e_noise``) and 357
  (``top_terr:boc_rate_pos``). The chain cases need a fine record of 59
  dumps and tracking up to a fourth navigation symbol (about 16.3 million
  cycles each), because the navigation check needs two symbols that start
  8 ms after the latest lock of the loop model (26 ms after the
  collection). Run on their own beside other jobs, they took 1,509 and
  1,090 CPU seconds (``COVERAGE=1 scripts/run_tests.sh
  top_terr:e2e_ca_short top+points:e2e_ca_short``). The CI run of
  ``0f07d0f`` took 2,413 s beside three gate-level runs, the longest case
  bounds it, and on an idle machine an earlier tree with a shorter
  ``e2e_ca_short`` took 1,492 s. No CI run has been made since the case
  grew.
- The top-level testbench simulates about 10,000 cycles per CPU second with
  coverage and about 15,400 without (``top:acq_r8``, section Simulation
  speed of ``doc/verification.rst``). The build options gain about 5 %,
  far from the factor of 1.5 to 2 that the CI budget needs. Coverage
  counting takes about a third of the time, and the design evaluation most
  of the rest. A profile of ``top:acq_r8`` without coverage (``perf
  record``, shares estimated from the statements of each sampled function)
  puts about 13 % in ``itz_trk_sched``, 10 % in the eight tracking lanes,
  7 % in ``itz_host_own`` and 4 % in ``itz_host_chan``. ``itz_trk_sched``
  and ``itz_host_own`` evaluate every one of their 48 channels in every
  cycle, with 48-step loops for the priority picks, although one or two
  channels change in a cycle.
- ``make models-full`` has not been run on the final tree. Its figures in
  the README come from the run on ``0ebfd74``, before the double-precision
  fine model took the quarter-period path and the record code phase of row
  C35. The quick mode (``make models``) passes on the final tree.
- The CI run of the final tree failed in the model targets and on three
  cases, each fixed after the run started and run again on its own. ``make
  models`` stopped in the fine detection points, because the target script
  read four values from the double-precision rate stage, which now returns
  five, and passes with the fix. ``top:e2e_ca_short`` and
  ``top_terr:e2e_ca_short`` stopped in vector generation (the loop-model
  prediction used a name of the BOC generator that its quarter-period
  rework had replaced) and pass with the fix (``scripts/run_tests.sh
  top:e2e_ca_short top_terr:e2e_ca_short``, 1,177 CPU seconds each).
  ``top:boc_ca_r32_short`` compared the candidates at the fine stage before
  the fine stage had taken the last four of its eight. The comparison now
  follows the last handover record, and the case passes
  (``scripts/run_tests.sh top:boc_ca_r32_short``, 575 CPU seconds without
  coverage). It has since moved to ``make test-long``, with
  ``top:boc_ca_r8_short`` as its CI twin.
- A mutant run ends at the first line that matches the failure pattern of
  ``scripts/run_tests.sh`` (``MISMATCH``, ``MODEL MISMATCH`` and ``ERROR``
  lines, ``%Error``), and counts as killed. A testbench that printed such a
  line and still passed would be counted wrong; no unit test prints one in
  a passing run of this tree.
- ``scripts/ci.sh`` runs the proofs beside the tests at normal priority,
  with ``FORMAL_JOBS`` at the core count. Their time limits are wall-clock
  limits of sby, so on a two-core machine, where they share the cores with
  the tests, a proof close to its limit could time out. The longest, the
  ``bmc`` task of ``trk_atomic``, needs about 170 CPU seconds against a
  limit of 2,400 s.
- The object cache of the mutant builds (``scripts/mutants_objcache.sh``)
  reuses an object when the compiler command, the C++ source with the files
  it includes and the generated headers are the same. It does not hash the
  Verilator runtime headers or the compiler, which it takes to be unchanged
  within one run of ``scripts/mutants.sh``, so that script empties the cache
  at its start.
- The two-core CI run (``.ci/run`` under ``taskset -c 0,1``) took 5,321 s,
  89 minutes of the two hours a landing allows, and was made beside ``make
  test-long`` on the other six cores of the machine, which share its memory
  and caches. A run on an idle two-core machine has not been made.
- Two of the 30 mutants survive and are waived, each with its reason in
  ``dv/mutants/waivers.tsv``: M08 is proved equivalent with eqy, and M21
  (``itz_trk_sched``, a reset value that is overwritten before it is read)
  is waived on an argument from the code, because its eqy run does not close.

- ``top:e2e_ca_noise`` and ``top:e2e_ca_edge`` (``make test-long``) failed
  PLL lock at their epoch 40.4 ms after the collection in the high-dynamic
  build. The signal's fine record takes the rate bin at +500 Hz/s (noise) or
  -500 Hz/s (edge) for a true 105.7 Hz/s, and at 40 ms the loop has not yet
  pulled in that rate error. The RTL followed the models there. The
  behavioral loop model of the generator left 140 (noise) and 159 (edge) of
  200 seeds without lock at that epoch, and the closed-loop replay of the
  bit-accurate models on each case's own samples gave no lock in 20 (noise)
  and 24 (edge) of 32 runs over start phases, code error signs and both
  switches, with -1.6 to -2.4 Hz and 0.020 to 0.026 chip where the run read
  -2.00 Hz and 0.022 chip, and 1.7 to 2.4 Hz and 0.021 to 0.025 chip where
  it read 2.31 Hz and 0.025 chip, at the C/N0 of the runs (``python3
  dv/tb/top/loop_trials.py e2e_ca_noise --epochs-ms 40 --replay 16`` and the
  same for ``e2e_ca_edge``). The generator printed the model's lock and did
  not check it. It now fails a case whose epoch comes less than 8 ms after
  the model's latest lock over its 12 seeds, as ``gen_boc.py`` does, which
  rejects the 40 ms epoch of both cases in both builds, and both cases now
  have their epoch 100 ms after the collection, as ``e2e_ca``. The longer
  sample file draws other noise, so the noise candidates and their records
  changed. At 100 ms the behavioral model holds lock in all of 200 seeds and
  every replay on the new samples has lock. ``top:e2e_ca_noise`` passes
  (``scripts/run_tests.sh top:e2e_ca_noise``, 16.5 million cycles, lock 11.1
  ms after the collection, -0.0004 chip, -0.77 Hz, four symbols).
  ``top:e2e_ca_edge`` locks at 42.0 ms and passes its epoch (-0.0005 chip,
  0.80 Hz). Its first symbol, which begins one period after the switch and
  ends before lock, has the other sign than the three after it. The replay
  on its samples gives that sign change for half of the start phases, a
  half-cycle change of the carrier during the pull-in, so the RTL follows
  the models here too. The navigation check took one common sign for every
  symbol of the record and failed the case. It now compares only the
  symbols that start after the first PLL lock that the testbench reads (a
  rule of the testbench, because the specification is silent, see the
  weaknesses below), and the case passes with two such symbols
  (``RUN_ARGS=+nav_flip_locked=1 scripts/run_tests.sh top:e2e_ca_edge``,
  938 CPU seconds, whose inverted copy of the fourth symbol the check
  rejected). Both pass in the terrestrial build (``scripts/run_tests.sh
  top_terr:e2e_ca_noise top_terr:e2e_ca_edge``, lock 12.1 ms, -0.0002 and
  -0.0003 chip, 0.49 and 0.59 Hz, four symbols each), the second of which is
  not in the release set. These runs and the high-dynamic run of
  ``e2e_ca_noise`` were made under the former check and loop set. With the
  present loop set (80 Hz PLL, 30 Hz FLL) both high-dynamic cases pass, with
  PLL lock 10.0 and 19.1 ms after the collection and three symbols after
  lock each (``scripts/run_tests.sh top:e2e_ca_noise top:e2e_ca_edge``).
  The terrestrial runs have not been repeated.
- ``top:track_cn0_35`` (``make test-long``) does not meet the lock rule of
  ``gen_track.py``. At 35 dB-Hz with a PLL lock threshold of 0.3 the
  behavioral model holds lock over 200 seeds only from 39.1 ms with the
  margin, after its first epoch at 33.6 ms (generator log), and with the
  epochs moved to 45 and 80 ms some seed still dropped lock shortly before
  each. Its run compares lock with the closed-loop model on the case's own
  samples, so the generator prints the rule and does not stop on it.
- ``gen_track.py`` starts the behavioral model of ``gen_boc.py`` from a
  channel's start phase error by handing it a noise generator whose first
  uniform draw is that error (``StartPhase``), because ``predict_tracking``
  draws a random start phase first. A change of the order of its draws
  would start the model from another phase without an error.
- The margins of the lock rule (8 ms after a handover, two updates after a
  host start) are chosen, not derived from the difference between the
  behavioral and the bit-accurate models.
- The 80 Hz PLL of the end-to-end cases, chosen so that the loop model
  locks before the 40 ms epoch of ``e2e_ca_short``, checks the Doppler at
  the epochs less tightly. Its bound is 49.6 Hz instead of the 19.8 Hz of
  the former 30 Hz set, and ``top:e2e_ca`` reads 9.27 Hz at its second
  epoch (``scripts/run_tests.sh top:e2e_ca``), where the former set gave
  2.20 Hz.
- ``dv/tb/top/loop_trials.py`` takes the Doppler bound of every C/A case
  from the loop set of ``gen_e2e.py``, so for the C/A cases of
  ``gen_boc.py`` (35 Hz PLL, 25 Hz FLL) it prints the bound of the 80 Hz
  set. The generators compute their own bounds and are not affected.

Weaknesses found by reasoning or probes
---------------------------------------

- Eight 4,092-chip candidates of T = 20 ms that complete together fit the
  fine schedule with less than 2 % of their 27 ms record to spare
  (``python3 dv/tb/facq/schedule.py``), because each of their nine FFT jobs
  can wait behind five 16,384-point search jobs.
- A C/A candidate among seven long-code candidates misses the fine schedule
  in 36 settings of T from 20 to 23 ms with a register NB of 1 to 3, by up
  to 16 % of its record (``python3 dv/tb/facq/schedule.py``, design review
  S1), because the long codes' FFT waits fill the engine.
- A coarse-search cell saturates at 2^32 - 1 in the model and the RTL, but
  no search can reach it (at most 504 jobs, each adding a power below 2^23 +
  2^10), so no test exercises the saturation.
- The rounded spectrum product can reach exactly 2^14 in theory, which is
  outside the FFT input bound. An assertion flags it and it was never seen.
- A -0.5 chip bump-jump and a step forward past a code period end with a
  secondary code are tested in the ``trk`` unit test only, because
  ``top:track_boc_lock`` makes no jump and the C/A slots of
  ``top:track_code_step_fwd`` have no secondary code.
- A code step is given by a 12-bit chip field, so a step of more than 2,047
  chips either way cannot be written for a 4,092-chip slot.
- The exact handover switch assumes that no host commit changed the code
  frequency or code phase of a fine channel at the two dumps before the
  handover.
- The jerk estimate of the high-dynamic loop settles in about 0.5 s and
  saturates near 119 Hz/s^2 at 16.368 Msps.
- The interface specification gives the navigation record no PLL-lock flag
  and does not say what the sign of a symbol formed before PLL lock means,
  although the carrier phase can still move by half a cycle in the pull-in
  after a handover (``top:e2e_ca_edge``). Software can only tell such a
  symbol from the start sample of its record and the time at which it read
  ``CH_STATUS[8]``. The end-to-end testbench compares the signs of symbols
  that start after the first lock it reads and checks earlier symbols only
  for their place in the records (rule in section End-to-end tests of
  ``doc/verification.rst``), so a sign change before lock is not caught
  there.
- The false-loss rates of bit and secondary-code sync at 25 and 30 dB-Hz
  are known from the sync model only (``dv/tb/sync/false_loss.py``, table
  in the unit document of ``itz_sync``), and the requirements give none to
  compare them with. The unit matched the model bit for bit on every prompt
  of ``sync:lowcn0`` (336,580 prompts, in CI) and ``sync:lowcn0_long``
  (3,351,580 prompts, in ``make test-long``). The prompts assume a locked carrier with
  Gaussian noise. Carrier phase error, cycle slips, prompts with
  ``prompt_locked`` low under ``cfg_sync[6]``, integration lengths above one
  code period and a slot change during a track run are not in them.
- At 25 dB-Hz with a lead of 6, the model lost a handover edge falsely 22
  times in the first 5 s of 100 trials (500 s in all), while the histogram
  is still nearly empty, and 19 times in the remaining 9,500 s.
- At 25 dB-Hz with data, the model locked the 25-chip secondary code one
  index off at the start of one of the 200 trials at loss count 5 (the only
  loss count examined for this) and lost the lock five symbols later.
- A moved bit edge is found only after up to about 69 data transitions with
  a lead of 6. In 500 model trials at 30 dB-Hz this took up to 3.2 s, and a
  removed C/A signal was declared lost after up to 10.6 s.
- Chips below a slot's length that were never written are returned as the
  RAM holds them, so software must load every chip of a slot.
- Reads of RAM entries not written since reset remain in the coarse
  accumulator banks, the code and secondary-code RAMs, the loop commit and
  handover RAMs, the symbol-sync state and mask RAMs, the host shadow and
  commit-time RAMs and the epoch latch store. Each is
  listed with the reason it is harmless in the "Reads before the first
  write" table of its unit document, and the read-before-write checker
  fails a test on any other such read. The checker works per RAM instance,
  so it cannot tell a listed read from a read of an unloaded chip below a
  slot's length.
- At 8.184 Msps a chip is exactly 8 samples, so the 0.25-chip BOC(1,1) DLL
  sees flat 1/8-chip steps that only code Doppler moves. In the loop model,
  from a 1/8-chip start at a Doppler of 1,700 Hz, the code error stays at
  0.043 chip from 52 to 116 ms, above the code bound after 100 ms.
  ``top:track_boc_lock`` runs at 2,900 Hz, where it settles.
- The C/N0 estimate needs a dump SNR above about 0 dB. At 25 to 30 dB-Hz
  with 1 ms dumps a 32-dump window often reads 0 and the mean falls 3 to 5
  dB low. A 4-dump window reads 1 to 2 dB high with a 4 dB spread, and a
  signal power that swings within the window reads 1 to 4 dB low at 45 to
  50 dB-Hz with 4 ms dumps (``python3 dv/tb/loop/cn0_bias.py``). Smoothing
  the window sums across windows would reach 1 dB at 25 to 30 dB-Hz and is
  not built.
- A 15 Hz PLL with a 10 Hz FLL needs about 200 ms to pull in after a
  handover from a 20 ms record, whose rate may be up to 500 Hz/s off
  (``python3 dv/tb/loop/pull_in.py``). The end-to-end cases program a 30 Hz
  PLL and a 20 Hz FLL, which lock in 69 dumps or fewer in the same model.
- A BOC(1,1) slot without a secondary code gets no bit edge at its
  handover, so bit sync counts 20 code periods before it declares an edge.
- A channel command written while a start of another channel waits for the
  loop engine waits up to one loop engine job. ``top:cmd_wait`` measured 90
  cycles at most, against 135 (16 plus a 119-cycle track update).
- Full rings are tested at sizes of one and two records only
  (``top:ring_full``, ``top:obs_ring_nav``), and a channel FIFO overflowing
  behind a full navigation ring is reached only behind a halted ring
  (``top:obs_irq_drop_short`` in CI, ``top:obs_irq_drop`` in ``make
  test-long``).
- A symbol change inside the 4 ms block of a snapshot splits the coarse
  peak of a memory code by about a bin. The end-to-end case places a code
  epoch near the start of the snapshot and searches on a quarter-bin grid.
- The same-cycle clear rule is checked at the top level for sources 2, 9,
  14 and 16 (``top:obs_irq``). Every source 0 to 17 is checked in the
  ``host`` unit test, because the ports cannot place the event cycle of the
  others exactly.
- Fine acquisition assumes code error zero in the 200-trial target. A code
  error of a quarter chip gives 180 of 200 in the model
  (``fine_trials.py --code-error 0.25``).
- The 2^20-sample AGC window is checked in the ``fe`` unit test with
  constant full-scale input only. Random input is checked with windows of
  2^8 and 2^9 samples.
- ``OVERRUN_COUNT`` and ``FE_ERROR_COUNT`` saturate at 0xFFFF and are
  cleared only by reset.
- A search started while the generator fills its slot is accepted and
  read a length of 1,023 (``top:rules_search_gen``). Which chips it
  correlated with is not checked, because the specification leaves it open.
- The code write races (``top:rules_fine_code``, ``top:rules_start_sweep``)
  accept either outcome from 3 cycles before to 16 cycles after a start is
  taken, because the specification gives no cycle at which a started channel
  becomes active. A raced ``CODE_DATA`` write rewrites the chips the slot
  already holds, so only its answer is checked.
- A stop written 300 cycles after an epoch tick, before the lanes reached
  ``S_e``, still cleared the channel's latch (word 2 and valid), which
  ``top:rules_epoch_mask`` accepts under the rule for a channel that stops
  before ``S_e``. The specification does not say that a stop can act on
  samples strobed before the command.
- ``itz_loop_engine.v`` is 795 lines, of which 356 are logic.
- The FLL stays on after PLL lock and raises the Doppler jitter of the BOC
  set by 47 % (1.21 Hz against 0.82 Hz at 48 dB-Hz, ``python3
  dv/tb/loop/loop_jitter.py``), because gating it by the lock needs a
  coefficient bit that the sets do not have.
- At 8.184 Msps a BOC(1,1) code error held at 1/16 chip by the DLL staircase
  raises the Doppler jitter from 1.21 to 1.48 Hz at 48 dB-Hz (``python3
  dv/tb/loop/loop_jitter.py``), because ``s_f`` assumes no correlation loss
  beyond the 2 dB implementation loss.
- A host start of the BOC(1,1) set within the start limits settles in 44 ms,
  after the ``1 / B_p`` of 40 ms from which the bounds apply, because that
  rule predates the settling time (``settling_s()`` in
  ``dv/model/itz_model/track.py``).
- The linearized loop, whose update drives the NCO two integrations after
  the one it was formed from, is unstable for ``B_p T`` above 0.17 with
  ``B_f = 0.4 B_p`` and above 0.21 without FLL (``loop_response()`` in
  ``dv/model/itz_model/track.py``), and no register check stops such a set,
  because the engine takes the coefficients as written. The BOC(1,1) set
  has ``B_p T = 0.1``.
- The FFT bank schedule proof (``dv/formal/fft/fft.sby``) is unbounded only
  for 64-point jobs of one transform. Larger sizes and batches rest on the
  address map proof and the simulation twins.
- The ``jobs`` cover task of ``dv/formal/fft/fft.sby`` (two whole 64-point
  jobs back to back, depth 165) has not been run to its end. It is not part
  of ``make formal``. A run to depth 150 reached a whole job (step 80) and an
  abort in the last pass of the next job (step 134), and was stopped at step
  136 after 82 minutes on the loaded machine.
- The epoch latch and update atomicity proof
  (``dv/formal/trk_atomic/trk_atomic.sby``) is bounded at depth 16, with only
  the top byte of each NCO word and update value free. The depth spans a
  whole dispatch that starts near the end of its block and holds ``S_e``, an
  update at a dump boundary and its dump. It does not span a dispatch over a
  whole 512-sample block, nor a latch in the dispatch that resumes after a
  commit.
- The ASAP7 macro models of the PDK cannot be used in Icarus (two are empty
  black boxes, and the others do not compile and return X while idle), so
  ``dv/gls/macros`` holds models of its own. With copies of those models
  that return X while idle, ``scripts/gls.sh map 1`` still passes, so the
  gate-level test does not show whether any read depends on the read-data
  hold that ``syn/ram_map`` assumes.
- ``make gls`` passes on the stitched full-size netlists of both builds.
  The high-dynamic netlist of the landed RTL passes (851,190 cells), and the
  terrestrial one was run on the RTL before the search refusal on a missing
  or short snapshot (``itz_rsmp``, ``itz_cacq`` and the top changed). The
  test tracks no channel, so the netlists of ``itz_trk``, ``itz_loop`` and
  ``itz_sync`` see only reset, register accesses and idle.
- The ``units`` mode of ``scripts/gls.sh`` runs the high-dynamic build
  only, because ``make synth-unit`` synthesizes every unit with
  ``HIGH_DYNAMIC`` 1 and the wrapper of a netlist stops on any other value.
  The terrestrial build has been simulated at gate level only as the whole
  stitched netlist of ``make gls GLS_NICKNAME=itz_gnss_terr``.
- Icarus is pessimistic where synthesis forms the reset or a load of a
  register from the register's own old value (``p & !p``), so a unit
  netlist can fail the gate-level test from X although it matches the RTL,
  and a change elsewhere in the unit can bring such a form back. Three such
  sources in ``itz_cacq`` netlists were removed in the RTL, the last in the
  reset and load of ``u_code_feed.remainder_reg`` and ``frac_reg``
  (``doc/verification.rst``, gate-level results). With ``GLS_WATCH_X=1``
  no net of the current ``itz_fe`` and ``itz_cacq`` netlists goes from
  known to X. A register that is X from time zero and stays X is not
  reported by ``WATCH_X``, so only the checks of the test stand against
  such a register.
- The one-cycle minimum reset of the interface specification is checked on
  the RTL by ``make reset-x`` with idle inputs and by
  ``top:obs_reset_min`` at power-up and four points of traffic. At gate
  level the test resets from X at power-up and then for one cycle in a
  search and in a record burst. The resets in traffic have been run on the
  full-size netlists of both builds (``make gls``) and on the landed
  ``itz_fe``, ``itz_rsmp`` and ``itz_cacq`` netlists with the other units
  as RTL.
- The RTL line and branch figures of ``make ci`` come from the unit tests
  and the top-level cases on the line-coverage build. A line or branch that
  only a case of the cover-point build (``top+points``) reaches is counted
  as missed. On the coverage data of the last CI run the unit tests alone
  reach 97.8 % of lines and 92.2 % of branches
  (``verilator_coverage --write-info`` on their ``coverage.dat`` files,
  then ``scripts/coverage_report.py``), so the branch figure is close to
  the 90 % at which the coverage report fails. The figures of the current
  CI set, with the line-coverage top-level cases added, have not been
  measured.
- The unit tests of ``trk`` and ``facq`` take 116 and 370 CPU seconds with
  coverage (``facq`` with its slot-group cases, run only, ``COVERAGE=1
  scripts/run_tests.sh facq``), and the top-level tracking and end-to-end tests 200 to 460 s
  each, longer than the other tests. Of the unit testbench builds,
  ``cacq`` takes 245 CPU seconds, and each of its four mutants rebuilds it.
- A fine candidate whose channel is released or stopped while its FFT job
  waits behind search jobs keeps that job requested until the FFT grants it
  and only then ends it with ``fft_job_abort``, so the other slots wait
  behind up to four 16,384-point search jobs (114,879 cycles from the stop
  to the abort in ``RUN_ARGS=+trace scripts/run_tests.sh
  facq:stop_fft_wait``). The internal interfaces let ``job_abort`` withdraw
  a job that has not been accepted, while the ``itz_fft`` unit document
  says that an abort is ignored while the engine serves the other client.
