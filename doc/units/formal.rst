Formal proofs
=============

The formal checks run with SymbiYosys. ``make formal`` runs
``scripts/formal.sh``, which runs every ``dv/formal/*/*.sby`` from its own
folder and fails on any result other than ``DONE (PASS)``. Each run has a
time limit of 1,200 s. You can run one proof by hand from its folder with
``sby -f -d <work folder> <file>.sby``.

Proofs
------

.. list-table::
   :header-rows: 1

   * - File
     - Property
     - Engine and depth
     - Wall time
   * - ``cacq/queue.sby``
     - The candidate queue (4 entries, 8-bit sequence numbers as data) delivers
       the entries in the order in which they entered, none lost or repeated,
       and its level and ``in_ready`` agree with the entries held.
     - ``abc pdr``, unbounded
     - 22 s
   * - ``trk/trk_sched.sby``
     - With 4 channels, 2 lanes and 8-sample blocks an eligible channel waits
       for at most 3 dispatches of other channels.
     - ``abc pdr``, unbounded
     - 6 s
   * - ``meas/meas.sby``
     - A post follows an accepted tick and never falls inside an open epoch,
       ``S_e`` stays fixed while the epoch is open, a record holds until it
       is taken, ``epoch_count`` moves only with ``epoch_done``, and the latch
       RAM is read only inside an epoch.
     - ``smtbmc yices``, bounded, 24 steps
     - 112 s
   * - ``fft/fft_map.sby``
     - The four bank words of a beat decode to the four positions of that
       beat, one per bank, for every beat count and span.
     - ``smtbmc yices``, k-induction (combinational)
     - 16 s
   * - ``fft/fft.sby``
     - A read of a set occurs only in the pass after the one that filled it
       and only after every beat of that pass was written. The output buffer
       never holds more than 16 beats.
     - ``smtbmc yices``, bounded, 45 steps
     - 415 s
   * - ``trk_atomic/trk_atomic.sby``
     - Epoch latch and commit atomicity of one tracking lane (below).
     - ``smtbmc bitwuzla``, bounded, 15 steps
     - 524 s

The wall times were measured one proof at a time with ``sby -f -d <dir>
<file>.sby`` from the proof folder on the shared 8-core machine, at a load
average between 12 and 22. Expect them to vary with the load by a factor of
about two. The times add up to about 18 minutes.

Atomicity of the epoch latch and the commit
-------------------------------------------

``dv/formal/trk_atomic/trk_atomic_formal.sv`` instantiates one
``itz_trk_lane`` (``HIGH_DYNAMIC = 1``) and binds the checker
``itz_trk_atomic_sva`` from ``dv/sva`` into it. The proof and the unit test
share that checker: with ``FORMAL`` defined it carries the one-expression
assertions and the cover points, otherwise the concurrent SVA assertions. The checker holds a reference of the channel
state, written from the NCO equations and the update table of the tracking
document. The reference loads the context and the mailbox when the lane loads
them, takes one step for every sample that the lane processes, and applies all
masked fields of the update in the same step as the boundary sample. The
lane applies them in two cycles (``ST_APPLY1``, ``ST_APPLY2``) after it has
stopped the block. Note that the reference takes its steps on the lane's own
``advance`` strobe, so the order in which ring samples reach the correlator is
not part of this proof. The unit test checks it through the dump sums.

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
only adds behaviour, because the correlator feeds nothing back into the NCOs.
Only the top byte of each NCO word and of each update value is free and the
lower bits are 0. With full-width data, ``smtbmc`` spends its time on adder
equivalence between the lane and the reference. It needed 4.5 minutes to
reach step 13, and every further step took longer. The proof is therefore
bounded and holds for that data subset. The full-width case is checked in simulation (below).

A cover run of the same harness (``mode cover``) reaches a commit at step 7
and the write-back after that commit at step 14, so a depth of 15 checks
both. A latch in the dispatch that resumes after a commit lies beyond this
depth (about step 20). That case follows from the write-back property
together with the latch property, because the resumed dispatch loads the
context that was written back and the latch property holds for any context.

The proof covers the ``HIGH_DYNAMIC = 1`` build. The same properties are
concurrent assertions in ``dv/sva/itz_trk_atomic_sva.sv``, bound to every lane
of both builds in ``make unit U=trk``. There the reference is loaded from the
full-width context RAM at every dispatch, and all six scenarios pass with the
checker bound. The checker adds about a third to the simulation time. Run
side by side on the same vectors, the test binary took 281 s with the
checker and 213 s without it.

Planted faults
--------------

Each fault was applied to a copy of ``itz_trk_lane.v`` under
``build/formal/mutants`` and run with the same harness at depth 14.

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
   * - the latch takes the secondary index, chip and chip fraction one cycle
       after the carrier fields
     - fails at step 8, latch content
   * - the lane leaves the block one sample after the boundary, so the update
       applies one sample late
     - fails at step 8, no sample after the commit
   * - same late-apply fault in ``make unit U=trk`` (``RTL_ROOT`` set to the
       copy)
     - the assertion "sample processed after the commit boundary" fires in
       ``corr``
