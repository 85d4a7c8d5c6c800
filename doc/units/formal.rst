Formal proofs
=============

The formal checks run with SymbiYosys. ``make formal`` runs
``scripts/formal.sh``, which starts every default task of every
``dv/formal/*/*.sby`` as its own job from the folder of its file. The jobs
run side by side, ``FORMAL_JOBS`` at a time (default: the ``nproc`` count),
and the jobs with the longest limits start first. Each file or task states
its time limit with the sby ``timeout`` option, and the script refuses a
file without one. Any result other than ``DONE (PASS)`` fails the run, so a
time-out, an induction that does not close (``UNKNOWN``) and an unreached
cover all fail. The script prints the wall time and the CPU time of every
job and their totals. You can run one task by hand from its folder with
``sby -f -d <work folder> <file>.sby <task>``.

Proofs
------

.. list-table::
   :header-rows: 1

   * - File and task
     - Property
     - Engine and depth
     - Time limit
   * - ``cacq/queue.sby``
     - The candidate queue (4 entries, 8-bit sequence numbers as data) delivers
       the entries in the order in which they entered, none lost or repeated,
       and its level and ``in_ready`` agree with the entries held.
     - ``abc pdr``, unbounded
     - 300 s
   * - ``trk/trk_sched.sby lemma``
     - With 4 channels, 2 lanes and 8-sample blocks the dispatch pointer
       stays on one channel for a bounded number of cycles and passes the
       eligible channel at most once (below).
     - ``abc pdr``, unbounded
     - 300 s
   * - ``trk/trk_sched.sby bound``
     - From the lemmas, an eligible channel is dispatched within 46 cycles
       with a free lane (``12 * NUM_CH - 2``).
     - ``smtbmc yices``, k-induction at depth 4, unbounded
     - 300 s
   * - ``meas/meas.sby prove``
     - A post follows an accepted tick and never falls inside an open epoch,
       ``S_e`` stays fixed while the epoch is open, a record holds until it
       is taken, ``epoch_count`` moves only with ``epoch_done``, and the latch
       RAM is read only inside an epoch.
     - ``smtbmc yices``, k-induction at depth 8, unbounded
     - 300 s
   * - ``meas/meas.sby cover``
     - Two whole epochs, each with a channel record, are reached.
     - ``smtbmc yices``, cover to depth 18
     - 300 s
   * - ``fft/fft_map.sby``
     - The four bank words of a beat decode to the four positions of that
       beat, one per bank, for every beat count and span.
     - ``smtbmc yices``, k-induction (combinational)
     - 300 s
   * - ``fft/fft.sby prove``
     - Bank schedule of 64-point jobs (below).
     - ``smtbmc yices``, k-induction at depth 4 with strengthening
       invariants, unbounded
     - 600 s
   * - ``fft/fft.sby cover``
     - The last pass of a job and a job after an aborted one are reached.
     - ``smtbmc yices``, cover to depth 56
     - 900 s
   * - ``trk_atomic/trk_atomic.sby bmc``
     - Epoch latch and commit atomicity of one tracking lane (below).
     - ``smtbmc bitwuzla``, bounded, 16 steps
     - 2,400 s
   * - ``trk_atomic/trk_atomic.sby cover``
     - A whole dispatch with ``S_e``, an update at a dump boundary and the
       write-back at the end of its block is reached.
     - ``smtbmc bitwuzla``, cover to depth 16
     - 900 s

The times below come from the formal part of ``make ci`` (``.ci/run`` from
a clean clone with an empty HOME, 8 jobs), which ran beside the builds and
tests of CI and a layout on the shared 8-core machine at a load average of
about 30. The CPU time is the user and system time of each sby run with its
solvers, as the script reports it. The wall time grows with the load, so the
CPU time is the better guide to a machine of your own.

.. list-table::
   :header-rows: 1

   * - Job
     - Wall time
     - CPU time
   * - ``meas/meas.sby prove``
     - 3 s
     - 1 s
   * - ``trk/trk_sched.sby bound``
     - 2 s
     - 1 s
   * - ``fft/fft_map.sby``
     - 6 s
     - 5 s
   * - ``meas/meas.sby cover``
     - 11 s
     - 5 s
   * - ``cacq/queue.sby``
     - 26 s
     - 10 s
   * - ``fft/fft.sby prove``
     - 43 s
     - 17 s
   * - ``fft/fft.sby cover``
     - 48 s
     - 19 s
   * - ``trk_atomic/trk_atomic.sby cover``
     - 108 s
     - 45 s
   * - ``trk/trk_sched.sby lemma``
     - 146 s
     - 63 s
   * - ``trk_atomic/trk_atomic.sby bmc``
     - 275 s
     - 154 s
   * - whole run
     - 275 s
     - 320 s

The ``bmc`` task of ``trk_atomic`` is the longest job and starts first, so
the whole run takes about as long as that task.

FFT bank schedule
-----------------

``dv/formal/fft/itz_fft_hazard_fv.sv`` drives ``itz_fft_ctrl`` with jobs of
the smallest size and beat configuration: 64 points in one transform
(``job_log2n`` 6, ``job_batch`` 1), so every pass has 16 beats and a job has
three passes (spans 4, 2 and 0). Job requests, input valid, output pops and
aborts are free in every cycle. The proof therefore takes in back-to-back
jobs, stalls in every pass, and an abort in any pass, in the gap between two
passes and in the last pass while the output buffer drains. The harness
models the output buffer level from ``push`` and the pops. The datapath, the
twiddles and the bank memories are left out, because the sequencer takes
nothing from them but ``fifo_empty``, which the harness computes from that
level. Larger sizes and batches are left out. The address map of every size
is proved by ``fft_map.sby``, and the simulation twins check every job of the
unit tests.

The harness holds one bank word, chosen freely in the first cycle (bank and
address), and stamps it with the pass that writes it. Because the choice is
free, the two word properties below hold for every word of the eight banks.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
     - Twin in ``dv/sva/itz_fft_sva.sv``
   * - read after the pass was written
     - Every read uses the set that the previous pass of the same job filled,
       and finds all 16 beats of that pass written.
     - ``a_read_after_pass_written``
   * - word read after its write
     - The watched word is read only in the pass that follows the pass that
       wrote it.
     - ``a_read_after_write`` (every word)
   * - word written once
     - The watched word is written at most once in a pass.
     - ``a_write_once_per_pass`` (every word)
   * - output buffer
     - The output buffer never holds more than 16 beats.
     - ``a_fifo_space``

The ``prove`` task adds strengthening invariants (``INVARIANTS`` defined).
They read the sequencer registers through hierarchical names, which is why
the harness is read with ``read_slang``. They state the following:

- the state, pass, span and beat count of an active job agree, the gap timer
  is at most 8 and the abort timer at most 12,
- the pass count of the harness follows ``pass_reg``, with one cycle of lag
  at ``pass_start``,
- in the gap and in the abort wait, the write pipeline has drained as far as
  the timer says, and an idle sequencer has nothing in flight,
- every valid write pipeline stage carries the beat number given by
  ``count_reg`` and the valid stages behind it, and the read and write
  address registers hold the bank words of their beat,
- in a pass that writes, the beats written plus the beats in flight equal
  ``count_reg``, and the set read by the pass holds 16 writes,
- in the last pass, the pops plus the reserved credit equal ``count_reg``,
  and the buffer level plus the beats in flight equal the credit,
- the watched word carries the stamp of the current pass exactly when one of
  the beats written so far in this pass maps to it, and the stamp of the
  previous pass exactly when a beat of that pass maps to it.

With these invariants ``smtbmc`` closes the induction at depth 4. The proof
is unbounded, so it holds for any number of jobs in any order of completion
and abort.

The ``cover`` task runs the same harness without the invariants. It reaches
a read of the watched word in pass 2 at step 55, and a read of the watched
word in pass 1 of a job that follows an aborted job at step 44. The ``jobs``
task is not a default task and ``make formal`` does not run it. It looks for
a whole job, an abort in the last pass of the next job and two whole jobs
back to back, within 165 steps. A run of this task at depth 150 (``nice -n 5``, at
the load given above) reached the end of the first whole job at step 80 and
an abort in the last pass of the next job at step 134. It was stopped after
82 minutes at step 136. Two whole jobs need about 160 steps, which is why
the depth is now 165.
The task has not been run to its end, so no cover trace shows a second whole
job. The unbounded proof includes it all the same.

Lane scheduler dispatch bound
-----------------------------

``dv/formal/trk/trk_sched_formal.sv`` instantiates ``itz_trk_sched`` with 4
channels, 2 lanes, 8-sample blocks and a 12-bit sample counter that never
wraps. A lane model in the harness is busy from a dispatch until its
write-back, and its completion is free. Commands, write-back results, dump
pushes, mailbox clears, latch reports, sample ticks and epoch posts are free
inputs within the rules below. One channel is watched, chosen freely in the
first cycle, so the proof holds for every channel.

The property counts, for the watched channel, the cycles in which it is
eligible and at least one lane is free (``lane_busy`` not all ones). The
count restarts whenever the channel is not eligible, and it is never
restarted by a cycle with all lanes busy. Eligible means running, not in a
lane, no stop pending, ready (``state_block < state_ready_block``), not in
overrun and not held by the dispatch interlock. The count must stay at or
below ``WAIT_BOUND = 12 * NUM_CH - 2``, which is 46 cycles here. A scheduler
that stops dispatching leaves the lanes free, so its count grows without
limit.

The environment follows these rules, each an ``assume`` in the harness:

.. list-table::
   :header-rows: 1

   * - Rule
     - Source
   * - ``cmd_kind`` 0 is never sent
     - not a command kind (internal interfaces)
   * - a dump push names a channel in a lane
     - only a lane pushes dumps
   * - ``epoch_post_sample`` is not below ``smp_count`` in the cycle of the
       post
     - internal interfaces, epoch latch
   * - ``epoch_post_valid`` is a one-cycle pulse, and two posts are at least
       6 cycles apart
     - ``itz_meas`` posts one cycle after an accepted tick and drops ticks
       until the last record of the epoch is taken. ``itz_trk`` answers with
       ``epoch_mask_valid`` two cycles after the post, and the epoch record
       follows two cycles after it at the earliest, so the next post is 6
       cycles after the previous one at the earliest

The internal interfaces give the 6 cycles (Epoch latch), which follow
from the steps in the ``itz_meas`` document and the mask timing of
``itz_trk``, and ``dv/sva/itz_trk_sva.sv`` checks them in simulation. The
bound depends on this spacing. With posts 4 cycles apart, posts could hold
every second decision of the pointer and the constants below would grow.
Commands need no rate limit. A command may come in every cycle, and a start
need not hold while ``cmd_ready`` is low.

Derivation of the bound
~~~~~~~~~~~~~~~~~~~~~~~

The dispatch pointer takes two cycles per channel, one to read and one to
decide. In the decision cycle it dispatches, moves on, stays for a recheck
when ``hold`` is high, or stays without a recheck when the channel is
eligible and no lane is free. ``hold`` has four causes: ``epoch_busy`` (the
post cycle and the next), ``disp_touched_reg`` and ``touch_now`` (a start or
a write-back of the channel at the pointer), and a stop by the stop pointer
at the same channel. A lane becomes busy only by a dispatch, so while the
pointer stays on one channel its counted cycles form one run, plus at most
one read cycle just after the previous dispatch, before the lane shows busy.

- On a channel other than the watched one, at most three holds come from that
  channel: a write-back or a start, then a stop, then a start. A further stop
  needs the stop pointer to come round again, ``2 * NUM_CH`` cycles later.
  A post holds exactly one decision, and posts 6 cycles apart hold at most
  one decision in three. The pointer therefore moves by the sixth decision
  after a lane is free, which is 11 counted cycles before the move
  (``STAY_OTHER``). After the extra read cycle the pointer has parked on an
  eligible channel, which leaves only two holds from it.
- On the watched channel, only posts hold, so it is dispatched by the second
  decision, 4 counted cycles before the move (``STAY_WATCH``).
- The pointer passes every other channel once. It passes the watched channel
  at most once before it dispatches it, because the check is read one cycle
  ahead and can miss a channel in the cycle it becomes ready.

With one counted cycle per move, the bound is ``12 (NUM_CH - 1) + 2
(STAY_WATCH + 1) = 12 * NUM_CH - 2``. It is an upper bound. The missed
check costs one cycle rather than five, so by the same count the longest
wait is at most ``12 * NUM_CH - 6``, which is not proved. The two stay
figures are tight. A stay of 11 cycles on another channel is reached at
step 23 (``abc pdr`` on the stay alone with a limit of 10), and a stay of 4
on the watched channel at step 15 (a bounded run of the ``lemma`` task with
``STAY_WATCH`` set to 3).

The proof has two default tasks. A 10-minute run of ``abc pdr`` on the count
alone (with a limit of 58) did not close, so the ``lemma`` task proves with
``abc pdr`` two lemmas, the stay on one position and the pointer walk (moves
from other channels plus the distance left to the watched channel at most
``NUM_CH - 1``, and after a pass of the watched channel exactly the moves
since). The ``bound`` task assumes the lemmas, which is sound because
``lemma`` proves them for the same harness, and closes by k-induction at
depth 4 that the count is at most the sum of the stays left behind and
therefore at most ``WAIT_BOUND``. Because ``bound`` assumes the lemmas, it
passes on a scheduler that breaks them, and only ``lemma`` fails there. The
``wait`` task is not a default task. It checks the count alone, without the
lemmas, with ``abc bmc3`` to depth 64 (steps 0 to 63), and shows a failing
count as a trace. It takes about 20 s.

The proof covers 4 channels only. The derivation does not depend on the
number of channels or lanes, as long as the stop pointer needs at least 8
cycles for a round (``NUM_CH`` of 4 or more). The simulation twin in
``dv/sva/itz_trk_sva.sv`` therefore counts the same cycles for every channel
and asserts the same ``12 * NUM_CH - 2`` (574 cycles at 48 channels), and it
checks the post spacing. It is bound in the ``trk`` unit testbench and in
the top-level testbenches.

Measurement epochs
------------------

``dv/formal/meas/itz_meas_formal.sv`` instantiates ``itz_meas`` with all 48
channels, the 48-bit sample index and free inputs. Reset is free after the
first cycle, so a reset in the middle of an epoch is included. The
properties are one-expression assertions on the ports. The ``prove`` task
closes the k-induction at depth 8 without added invariants, so the proof is
unbounded and spans any number of epochs. Nothing is reduced. The ``cover``
task reaches the end of the first whole epoch with a channel record at step
10 and of the second at step 17. The twins are concurrent assertions in
``dv/sva/itz_meas_sva.sv`` (``a_post_cause``, ``a_post_open``,
``a_se_stable``, ``a_rec_hold``, ``a_count_step`` and ``a_read_open``), bound
in ``make unit U=meas`` and in the top-level testbenches.

Atomicity of the epoch latch and the commit
-------------------------------------------

``dv/formal/trk_atomic/trk_atomic_formal.sv`` instantiates one
``itz_trk_lane`` (``HIGH_DYNAMIC = 1``) and binds the checker
``itz_trk_atomic_sva`` from ``dv/sva`` into it. The proof and the unit test
share that checker: with ``FORMAL`` defined it carries the one-expression
assertions and the cover points, otherwise the concurrent SVA assertions.
The checker holds a reference of the channel state, written from the NCO
equations and the update table of the tracking document. The reference loads
the context and the mailbox when the lane loads them, takes one step for
every sample that the lane processes, and applies all masked fields of the
update in the same step as the boundary sample. The lane applies them in two
cycles (``ST_APPLY1``, ``ST_APPLY2``) after it has stopped the block. Note
that the reference takes its steps on the lane's own ``advance`` strobe, so
the order in which ring samples reach the correlator is not part of this
proof. The unit test checks it through the dump sums.

The proof asserts the following, each as a one-expression assertion:

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - state at every sample
     - Whenever the lane processes a sample, its NCO registers, mode, slot,
       spacing and block offset equal the reference for that sample. A field
       applied early, late or at a sample other than the boundary fails here.
   * - no sample after the commit
     - After the boundary at which the update applies, the lane processes no
       further sample in the same dispatch.
   * - latch raised at ``S_e``
     - ``latch_req`` is high exactly while the reference has a latch pending,
       which starts after the armed sample ``S_e`` is processed.
   * - latch content
     - While ``latch_req`` is high, every field of ``latch_data`` (carrier
       frequency, cycle count, phase, secondary index, chip and chip
       fraction) equals the reference state at the start of ``S_e``.
   * - dump state
     - While ``dump_req`` is high, the boundary sample and the 64-bit code
       fraction of the dump equal the reference after the whole update.
   * - write-back
     - While ``wb_req`` is high, the context written back (all NCO fields,
       settings and the length flag) equals the reference, and the resume
       offset is the sample after the last one processed.

The environment follows the specification: the lane is given one ring slot in
eight with the data one cycle after the read, the code service answers only
open requests with a fixed length of 128 to 4,092 chips, and grants follow
requests. The first context and every update stay inside the limits of the
tracking document (chip below the length, integration length 1 to 20, code
frequency below 0.24 chip per sample, code phase step below the length, and
secondary index below its length). Later dispatches resume at the offset and
with the context of the last write-back. Dispatch flags, the epoch offset and
the mailbox are free.

Two reductions keep the run short. The correlator outputs (``corr_busy``,
``corr_dump``, ``corr_dump_acc`` and ``acc``) are cut to free values, which
only adds behaviour, because the correlator feeds nothing back into the
NCOs. Only the top byte of each NCO word and of each update value is free
and the lower bits are 0. With full-width data, ``smtbmc`` spends its time
on adder equivalence between the lane and the reference. It needed 4.5
minutes to reach step 13, and every further step took longer. The proof is
therefore bounded and holds for that data subset. The full-width case is
checked in simulation (below).

A lane works on one block of 512 samples per dispatch, from the dispatch
offset to the end of the block, or up to the boundary at which it commits an
update. The dispatch offset is free, so the ``cover`` task can look for a
whole dispatch that starts late in its block. It measures the steps at which
the events are first reached:

.. list-table::
   :header-rows: 1

   * - Event
     - Step
   * - a commit of an update at a dump boundary
     - 7
   * - a commit at a later sample than ``S_e`` of the same dispatch
     - 8
   * - the dump of that boundary, raised after the commit
     - 12
   * - the write-back of a dispatch with ``S_e``, the commit and its dump,
       resuming at the start of the next block
     - 14
   * - the same write-back when ``S_e`` is an earlier sample than the
       boundary
     - 15

The witness at step 14 is a dispatch of one sample at offset 511, which is
at once ``S_e``, the update boundary and the last sample of the block. The
witness at step 15 starts at offset 510, latches ``S_e`` there and commits
the update at 511. The ``bmc`` task therefore runs to depth 16 (steps 0 to
15), and both tasks share that depth. Every further sample before the
boundary adds one step, so a dispatch over a whole 512-sample block is out
of reach of this proof. It is checked in simulation (below). A latch in the
dispatch that resumes after a commit lies beyond the depth as well. That
case follows from the write-back property together with the latch property,
because the resumed dispatch loads the context that was written back and the
latch property holds for any context.

The proof covers the ``HIGH_DYNAMIC = 1`` build. The same properties are
concurrent assertions in ``dv/sva/itz_trk_atomic_sva.sv``, bound to every lane
of both builds in ``make unit U=trk``. There the reference is loaded from the
full-width context RAM at every dispatch, and all six scenarios pass with the
checker bound. The checker adds about a third to the simulation time. Run
side by side on the same vectors, the test binary took 281 s with the
checker and 213 s without it.

Planted faults
--------------

The faults below are deliberate test bugs. Each was applied to a copy of
one RTL file under ``build/formal/mutants``, never to ``rtl/``, and the
harness of the proof was run on that copy. The FFT faults ran as bounded
checks of the ``fft.sby`` harness without the invariants (``mode bmc``,
depth 34 or 45), so that the failing property and its step are reported. The
measurement fault ran with the ``prove`` task of ``meas.sby``. The ``prove``
task of ``fft.sby`` does not pass on any of the three FFT faults either (the
induction ends ``UNKNOWN`` for the gap and the write fault, and an invariant
fails in the base case for the read fault), so ``make formal`` fails on
each. The lane
faults ran with the ``trk_atomic`` harness at depth 14. The scheduler faults
were applied to a whole copy of ``rtl/`` and ran with the ``lemma``,
``bound`` and ``wait`` tasks of ``trk_sched.sby``. The ``bound`` task passes
on all three, because it assumes the lemmas that they break, so ``make
formal`` fails on each through ``lemma``.

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
   * - ``itz_fft_ctrl.v``: the gap between passes is cut from 8 to 2 cycles
       (``GAP_CYCLES``)
     - fails at step 23, read after the pass was written
   * - ``itz_fft_ctrl.v``: the read address is formed from the previous beat
       count (``count_reg - 1``)
     - fails at step 29, word read after its write
   * - ``itz_fft_ctrl.v``: the write address drops bit 0 of the beat count
     - fails at step 11, word written once
   * - ``itz_meas.v``: ``S_e`` is also taken at a tick that is dropped inside
       an open epoch
     - fails in the base case at step 4, ``S_e`` stays fixed
   * - same ``S_e`` fault in ``make unit U=meas`` (``RTL_ROOT`` set to a copy
       of ``rtl/`` with the fault)
     - ``a_se_stable`` fires ("S_e changed inside an open epoch")
   * - ``itz_trk_lane.v``: the latch takes the secondary index, chip and chip fraction one cycle
       after the carrier fields
     - fails at step 8, latch content
   * - ``itz_trk_lane.v``: the lane leaves the block one sample after the boundary, so the update
       applies one sample late
     - fails at step 8, no sample after the commit
   * - same late-apply fault in ``make unit U=trk`` (``RTL_ROOT`` set to the
       copy)
     - the assertion "sample processed after the commit boundary" fires in
       ``corr``
   * - ``itz_trk_sched.v``: ``disp_fire`` is constant 0
     - ``lemma`` fails at step 20, pointer walk. ``wait`` fails at step 58
   * - same fault in ``scripts/run_tests.sh trk`` (``RTL_ROOT`` set to the
       copy)
     - the dispatch bound fires in ``corr`` ("channel 5 eligible with a free
       lane for more than 574 cycles")
   * - ``itz_trk_sched.v``: ``hold`` is also high while any channel waits
       for its epoch latch (``epoch_wait_reg``)
     - ``lemma`` fails at step 21, stay on one position. ``wait`` fails at
       step 58
   * - same fault in ``scripts/run_tests.sh trk``
     - the dispatch bound fires in ``corr`` after the epoch mask ("channel 0
       eligible with a free lane for more than 574 cycles")
   * - ``itz_trk_sched.v``: the dispatch pointer moves on when no lane is
       free
     - ``lemma`` fails at step 38, pointer walk. ``wait`` fails at step 59
