Coarse search (itz_cacq)
========================

``itz_cacq`` runs the FFT code-phase search over a captured snapshot. It
computes the code spectrum once, then works through the Doppler hypotheses in
groups that share one sub-bin offset. For every group and block it takes one
forward transform of the wiped block, and for every hypothesis, mask and
sideband offset one inverse transform of the rotated product with the
conjugate code spectrum. The squared magnitudes are added into one
accumulator plane per hypothesis. When a plane is complete its peak, second
peak and sum are found, the threshold is applied, and the result goes to a
staging table. At the end of the search the staging table is deduplicated
and the survivors enter the 16-entry candidate queue in hypothesis order.

All transforms run on client ``a`` of the shared engine ``itz_fft``. The
arithmetic is the one of "Coarse search arithmetic" in the interface
specification, and the candidates and staging values are bit-identical to
the bit-accurate model. The rules that the specification leaves open are
fixed in `Arithmetic rules`_ below.

Ports
-----

The port list is fixed by the top level.

.. list-table::
   :header-rows: 1

   * - Group
     - Direction
     - Use
   * - ``cmd_valid``, ``cmd_abort``
     - in
     - One-cycle pulses from ``SRCH_CTRL`` (go and abort).
   * - ``cmd_*`` fields
     - in
     - The ``SRCH_*`` register fields. They are sampled in the cycle of
       ``cmd_valid`` and may change during the search.
   * - ``snap_busy``, ``snap_tag_*``
     - in
     - Capture in progress, and the tag of the snapshot. The tag is sampled
       with the command. ``snap_tag_epoch`` is not used, because the
       candidate record carries no epoch count.
   * - ``snap_valid``, ``snap_words``
     - in
     - From ``itz_rsmp``: the last capture has ended, and the words it
       wrote (1 to 8,192). Both are levels that change only when a capture
       starts or ends.
   * - ``busy``, ``done``, ``aborted``, ``refused``
     - out
     - Status, see `Status`_.
   * - ``search_id``, ``cand_count``, ``cycles``
     - out
     - ``SRCH_STATUS`` and ``SRCH_CYCLES`` fields.
   * - ``snap_rd_*``
     - both
     - Snapshot read port, owned by the search while ``busy`` is high.
   * - ``code_rd_*``
     - both
     - Client 8 of the code read service.
   * - ``fft_*``
     - both
     - Client ``a`` of the FFT engine. ``fft_job_batch`` is always 1.
   * - ``cand_*``
     - both
     - Candidate queue output, valid/ready with the 384-bit record.

Status
------

.. list-table::
   :header-rows: 1

   * - Signal
     - Behaviour
   * - ``busy``
     - Rises in the cycle after an accepted ``cmd_valid`` and falls in the
       cycle in which ``done`` pulses.
   * - ``done``
     - One-cycle pulse when a search ends, normally or by abort. It is
       driven straight into the interrupt source, so it is a pulse and not
       a level.
   * - ``aborted``
     - Level. Set in the cycle before the ``done`` pulse of an aborted
       search, cleared when the next search is accepted.
   * - ``refused``
     - One-cycle pulse in the cycle after a refused ``cmd_valid``.
   * - ``search_id``
     - Increments when a search is accepted. The first search after reset
       has id 1, and its candidates carry that id.
   * - ``cand_count``
     - Candidates of the last search that entered the queue.
   * - ``cycles``
     - Cycles from the ``cmd_valid`` cycle to the cycle in which the last
       candidate entered the queue, or to the cycle before ``done`` when
       there is no candidate.

A command is refused when a search is busy, when ``snap_busy`` is high, when
a field is outside its range (log2 N outside 6 to 14, K of 0, a hypothesis
count of 0 or above 128, or a mask count of 0 or above 4), when
``snap_valid`` is low, or when K times N exceeds ``8 * snap_words``. The
last rule also refuses K times N above the 65,536 samples of the snapshot.
A refused command changes nothing.

The snapshot check is a register (``snap_fits_reg`` in ``itz_cacq_seq``)
that compares ``K << log2 N`` with ``8 * snap_words`` in every cycle, so the
shifter and the compare stay off the accept path. It uses the fields and the
snapshot inputs of the cycle before ``cmd_valid``. The host meets this,
because a ``SRCH_CFG`` write and the go of the next ``SRCH_CTRL`` write are
at least three cycles apart, and ``snap_valid`` falls only together with a
rising ``snap_busy``. When a capture ends, the register rises one cycle
after ``snap_valid``, together with ``SNAP_STATUS[1]``, so a go in the
cycle between is refused as the specification requires. Reset clears the
register, so a command at the first rising edge with ``rst_n`` high is
refused as well.

Search sequence
---------------

The sequencer (``itz_cacq_seq``) issues the jobs in this order:

1. The code transform (forward, N points).
2. For every group, and for every block ``b`` of that group, the signal
   transform of block ``b``.
3. After it, for every hypothesis of the group in hypothesis order, every
   mask in register order and every sideband offset, one correlation
   transform (inverse). In sideband mode 3 the offset ``+SB_ROT`` comes
   before ``-SB_ROT``.

Groups are formed by scanning all hypotheses once per group. The first
hypothesis not yet taken fixes the sub-bin class, and the following
hypotheses of that class join until the group holds ``min(16384/N, 128)``
hypotheses. Plane ``p`` of a group is the accumulator region
``p*N`` to ``p*N + N - 1``.

The engine takes one job at a time. A feeder is started when its job is
offered, so up to eight beats wait in the input FIFO while the engine
finishes the previous job. A correlation job that follows a signal
transform is offered only after that transform has pulsed ``fft_done``,
because it reads the spectrum that the transform writes.

Feeders
-------

The code feeder (``itz_cacq_code_feed``) runs four code NCOs, one per input
lane, started at ``n = k*N/4``. The start chip of each lane is reduced
modulo the slot length with a 14-step restoring subtraction after the first
window has returned the length. Each lane keeps one 128-chip window and
fetches the next one from the code read service when it runs out. This
costs some stall cycles, but the code transform runs once per search.

The snapshot feeder (``itz_cacq_snap_feed``) reads the four words of samples
``n`` to ``n+7`` of every quarter into one of two buffers, and serves eight
beats from the other, so one beat per cycle leaves it. The wipe-off runs
four NCO phases in parallel. Lane ``k`` adds ``(k * f_h) << 14`` to the phase
of lane 0, which is ``phi`` of ``n + k*N/4`` for every N. The table is
``itz_wipe_table`` of the front end. The feeder reads words 0 to
``K*N/8 - 1``, which the snapshot check keeps within the words of the last
capture.

The product feeder (``itz_cacq_prod_feed``) reads the code spectrum at row
``n`` of every bank and the signal spectrum at row ``u mod N/4`` of every
bank, where ``u = (n + r_h + o) mod N``. The rotated bins of the four lanes
have the top bits ``u[L-1:L-2] + k``, so they sit in four different banks at
one row, and the bank outputs are rotated into the lanes. The products have
their own pipeline stage, as do the sums and the scaling with the mask.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Organisation
     - Bank of an entry
   * - Signal spectrum
     - 4 x ``itz_ram_1rw`` 4,096 x 36
     - bin bits ``[L-1:L-2]``, row ``bin[L-3:0]``
   * - Code spectrum
     - 4 x ``itz_ram_1rw`` 4,096 x 36
     - bin bits ``[L-1:L-2]``, row ``bin[L-3:0]``
   * - Accumulator
     - 8 x ``itz_ram_1rw`` 2,048 x 32
     - ``{bin[L-4], bin[L-1:L-2]}``, row ``{p, bin[L-3], bin[L-5:0]}``
   * - Staging table
     - ``itz_ram_1r1w`` 128 x 87
     - one entry per hypothesis
   * - Candidate queue
     - ``itz_ram_1r1w`` 16 x 384 and a head register
     - in order

Output beat ``m`` holds positions ``4m`` to ``4m+3``. The last radix-4 digit
of a position is its lane ``k``, and it becomes the most significant digit of
the bin after digit reversal, so ``bin[L-1:L-2] = k`` for every beat. This
holds for odd L as well, because the radix-2 digit of the first pass is the
least significant digit of the bin and L is at least 7 then. The next digit
gives ``bin[L-3:L-4] = m[1:0]``, so bit ``L-4`` toggles from beat to beat.
The spectrum writes therefore use four different banks, and the accumulator
reads of one beat use the four banks of one parity.

Accumulation
------------

The accumulator (``itz_cacq_accum``) reads the four cells of a beat one
cycle after the beat is accepted and writes them back five cycles later.
Because the distance is odd, the write of beat ``m`` falls on the other
parity than the read of beat ``m+5``, and no bank sees two accesses in one
cycle while beats arrive back to back. When beats arrive with gaps, the
unit holds ``fft_out_ready`` low in any cycle where the next read would meet
a write of the same parity. The pipeline stages are: read and squares,
power and exponents, alignment shifts, add, saturation and write.

The plane exponent ``e_a`` is kept per plane slot in flops. It is read at the
first beat of a job, and the new ``e' = max(e_a, e)`` is written at its last
beat.

Peak and threshold
------------------

During the last job of a plane, ``itz_cacq_peak`` takes the written cells
and keeps the running peak (lowest bin on ties) and the 48-bit sum. After
the last beat of that job, the output stream is held while the plane is
scanned once more, eight cells per cycle, for the second peak outside the
dedup window of the final ``n1``. A single pass cannot give this value,
because ``n1`` is not known until the plane is complete. The scan takes
``N/8`` cycles plus about 20 cycles for the pipeline and the threshold test,
which is computed as three 16 x 16 products, two adds and one compare.

Arithmetic rules
----------------

The rules below are not stated in the interface specification. The
bit-accurate model follows the same rules where it covers the case.

- A cell that would exceed 32 bits saturates at ``2^32 - 1``, and the model
  does the same. No search can reach it. A plane takes at most 504 jobs (63
  blocks, 4 masks, 2 sidebands). The last IFFT pass is radix 4 with inputs
  of at most ``2^14`` per component, so ``|z|^2`` stays within ``2^33`` plus
  the twiddle rounding and ``P`` below ``2^23 + 2^10``. A cell therefore
  stays below 4,228,900,000.
- The second peak is 0 when no cell lies outside the dedup window.
- The plane sum wraps at 48 bits.
- ``d_h`` and the Doppler in Hz wrap at 32 bits.
- Candidate record bits 23, 30, 31, 383 and 382 and the upper two bits of
  the code offset field are zero.
- The code length and BOC flag of the candidate record are the values the
  code feeder read with the first code window of the search. The code
  increment, sideband mode and ``SB_ROT`` are the register values sampled
  with the command.

Abort and reset
---------------

An abort while busy stops the feeders, pulses ``fft_job_abort`` once when a
job is open and drops the beats in the input FIFO. A job that waits for the
engine at the abort is not withdrawn, because a client never withdraws an
FFT request (see FFT clients in the internal interfaces document). The unit
keeps ``fft_job_valid``, the job fields and the input beat that it offers
until the engine grants the job, and it ends that job with one
``fft_job_abort`` in the cycle after the grant. Only then are the remaining
beats of the input FIFO dropped. The unit waits until the engine has pulsed
``fft_done`` for every job it was granted, discarding any output beats, and
ends with ``done`` and ``aborted``. A job that waits behind a fine
acquisition job therefore delays the end of the abort until the engine has
finished the fine job.

When the open job ends in the cycle of the abort, its ``fft_job_abort``
reaches the engine in the grant cycle of the waiting job, where the idle
engine ignores it, and the pulse in the next cycle ends the waiting job.
This is the only case with two ``fft_job_abort`` cycles in a row.

Candidates already in the queue stay there, and no later candidate enters
it. An abort during deduplication therefore keeps the candidates pushed up
to and including the abort cycle, and ``cand_count`` counts them. An abort
in the last cycle of a search (``ST_DONE``) is ignored. A code read that is
pending at the abort keeps its request until its ack, as the read service
requires.

A reset clears the search, the staging state and the candidate queue. A
command at the second rising edge with ``rst_n`` high is accepted when the
snapshot inputs allow it, and one at the first edge is refused (see
`Status`_). The host cannot issue a go that early.

Reads before the first write
----------------------------

The RAMs are not cleared, and after power-up they hold random values. The
read below can return a value that was never written, and it reaches no
decision or record. The peak scan reads a plane only after its last job, and
every job writes all N cells of its plane, so the scan reads only cells of
the current search. The staging window reads only hypotheses below the
count, which the search has written, and loads the absent upper neighbour of
the last hypothesis as zero. The snapshot RAM of ``itz_rsmp`` has no entry,
because a search is refused unless the last capture wrote every word that
it reads.

.. list-table::
   :header-rows: 1

   * - Instance (below ``itz_gnss``)
     - Read
     - Why it is harmless
   * - ``u_cacq.u_accum.g_bank[*].u_ram``
     - Cells of a beat on the first job of a plane
     - That job stores ``P`` and takes its own exponent. The cell read is
       replaced by zero before the add, and the stored plane exponent flop is
       not used either.

The unit tests run with random initial RAM contents, which exercises this
read. The checker ``itz_cacq_stage_sva`` asserts that the staging table is
read only below the count.

Cycle budget
------------

The C/A target (N = 2,048, K = 10, 41 hypotheses in 500 Hz steps, one mask)
forms six groups (21 and 20 hypotheses of two sub-bin classes, eight per
group), so it runs 1 code, 60 signal and 410 correlation transforms. A
2,048-point transform is six passes of 512 beats with a pipeline gap after
each pass, about 3,150 cycles, which gives about 1.48 million cycles for the
471 transforms. The plane scans add 41 x (256 + 20) cycles and the
deduplication about 300 cycles.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
     - Measured by
   * - Cycles from command to last candidate, C/A target
     - 2,000,000
     - 1,476,616 (a few cycles more or less between runs, with the random
       code-read latency of the testbench)
     - ``make unit U=cacq`` (``MEASURE search_cycles``)

The search holds its priority on the engine, so fine acquisition jobs add at
most one job in five. That case is not measured by the unit test.

Transform size
--------------

The spectra, the accumulator and the bin arithmetic follow from the same
``ITZ_FFT_LOG2N_MAX`` in ``rtl/itz_defs.vh`` as ``itz_fft`` (14 unless it is
defined ahead of that file). For a largest transform of ``2^Lmax`` points,
each spectrum bank holds ``2^(Lmax-2)`` words and each accumulator bank
``2^(Lmax-3)`` cells, bins and bin rotations are ``Lmax`` bits wide, and the
code feeder reduces an ``Lmax``-bit chip index in ``Lmax`` steps. A group
holds ``min(2^Lmax/N, 128)`` hypotheses, so the plane exponents of the
accumulator and the member rotations and hypotheses of the sequencer have
``min(2^(Lmax-6), 128)`` entries. A go with log2 N above ``Lmax`` is refused
like any other field out of range. The bins are the low ``Lmax`` bits of each
``fft_out_index`` lane, the sideband rotation is the low ``Lmax`` bits of
``cmd_sb_rot``, and the masks are compared at their full 14 bits. The code
offset keeps its 14-bit field in the staging table and in the candidate
record.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full size
     - 256 points
   * - ``ITZ_FFT_LOG2N_MAX``
     - 14
     - 8
   * - Largest transform
     - 16,384 points
     - 256 points
   * - Spectrum bank
     - 4,096 x 36
     - 64 x 36
   * - Accumulator bank
     - 2,048 x 32
     - 32 x 32
   * - Largest group, accumulator planes
     - 128
     - 4 (N = 64)

The host registers and ``itz_fft`` in ``itz_gnss`` keep the full size, and
the interface specification allows log2 N up to 14. The datapath between the
transforms keeps 18-bit I and Q and 32-bit cells at every size. The unit stays
above 40,000 cells at 256 points, so it is laid out at full size by its
sub-modules (``doc/units/timing.rst``, Layout).

Verification
------------

The unit testbench (``dv/tb/cacq``) connects the unit to the real
``itz_fft``, a behavioural snapshot memory and a behavioural code read
service with random latency. In the cases small, odd, dedup, full, large, ties
and boc the testbench closes the FFT output stream in one cycle of eight at
random, so that the accumulator must hold beats back at its bank guard.
``gen_vectors.py`` writes the snapshots, codes,
registers, expected candidates and expected staging values from
``coarse_search`` of the bit-accurate model. The testbench compares every
candidate and every staging write with the model and fails on the first
difference. Run it with ``make unit U=cacq``.

.. list-table::
   :header-rows: 1

   * - Case
     - Configuration
     - What it checks
   * - small
     - N = 256, K = 2, 5 hypotheses
     - Candidates, a command refused without a valid snapshot, on a
       snapshot one word short of K times N, with K times N of 81,920
       samples, during capture and while busy, then accepted on a snapshot
       of exactly K times N
   * - odd
     - N = 128, K = 3, BOC, sideband mode 3, two masks, 6 classes
     - Radix-2 first pass, masks, sidebands, one group per class
   * - dedup
     - N = 1,024, K = 2, 9 hypotheses, strong signal between cells
     - Nine detections reduced to one candidate
   * - full
     - N = 64, K = 1, 40 hypotheses, threshold 0
     - 39 candidates through a queue held full for 2,000 cycles
   * - abort
     - small search aborted with a transform in flight
     - One ``fft_job_abort`` for the transform in flight and, when a job
       waits at the abort, its grant and one ``fft_job_abort`` for it, no
       other job, no candidate, ``aborted``
   * - again
     - small search after the abort
     - Recovery after an abort
   * - large
     - N = 16,384, K = 1, 3 hypotheses
     - Largest transform, one hypothesis per group
   * - target
     - C/A target configuration
     - Candidates and the cycle budget
   * - reset
     - small search reset after 1,500 cycles
     - Command in the second cycle after reset
   * - abort_early
     - small search aborted two cycles after the command
     - Abort with a code read pending and the code transform open
   * - ties
     - all-zero snapshot, threshold 0, 6 hypotheses
     - Lowest bin among equal cells, lower hypothesis among equal peaks
   * - boc
     - N = 256, K = 2, BOC slot in sideband mode 0
     - Subcarrier sign in the code spectrum
   * - ca_4096
     - N = 4,096, K = 1, 1,023-chip C/A code at 4.096 Msps
     - Candidate record with the 4.096 Msps code increment
   * - boc_4096
     - N = 4,096, K = 1, 1,023-chip BOC code at 4.096 Msps, sideband mode 0
     - Candidate record with the BOC flag and the code increment
   * - abort_dedup
     - full search aborted in the cycle after its first candidate enters
       the queue
     - The queued candidates are the first ones of the model, at least one
       and fewer than all, ``cand_count`` counts them, no ``fft_job_abort``,
       ``aborted``
   * - go_abort
     - small search started by ``cmd_valid`` and ``cmd_abort`` in one cycle
     - The abort is ignored, the search ends with all candidates of the
       model and without ``aborted``
   * - go_abort_busy
     - ``cmd_valid`` and ``cmd_abort`` in one cycle while a small search
       runs its transforms
     - The go is refused, the search id stays, the running search ends
       with ``aborted``, one ``fft_job_abort`` and no candidate
   * - abort_last
     - five small searches, each after a reset, the first two without abort
       to find the end (``done`` 91 cycles after the last ``fft_done``), then
       an abort in the last cycle with ``busy`` high, in the ``done`` cycle,
       and two cycles before the end
     - The first two aborts are ignored (``done`` as measured, all
       candidates, no ``aborted``), the third ends the search with
       ``aborted``
   * - abort_offer
     - three searches of N = 128, K = 2, 6 hypotheses and two masks, each
       after a reset, aborted from 500 cycles after the go while a job
       waits for the engine: behind a 2,048-point fine job, behind the
       previous coarse job, and in the last cycle of the previous coarse
       job. Each is followed by the same search without abort.
     - The waiting job keeps ``fft_job_valid`` and is granted, exactly one
       ``fft_job_abort`` follows its grant, no other job is granted, the
       open coarse job gets its own ``fft_job_abort``, the fine job
       delivers all its output, and the search ends with ``aborted`` and no
       candidate. The next search matches the model.

The bound checkers (``dv/sva/itz_cacq_sva.sv``) check the valid/ready and
request/ack holds (a job request and an input beat are held also across an
abort), the FFT input bound ``|I|, |Q| < 2^14``, that no input follows an
abort other than the beat held for a waiting job, that no spectrum bank is
read and written in one cycle, that no accumulator bank sees two accesses in one cycle, that a command
without a valid snapshot or with K times N above ``8 * snap_words`` is
refused (``a_refuse_snapshot``), that the input
FIFO never overflows, and the candidate queue order against a shadow queue.
The testbench also binds the engine assertions of ``dv/sva/itz_fft_sva.sv``
to its ``itz_fft``, whose port ``f`` serves the fine jobs of a testbench
client.

The candidate queue is proved with SymbiYosys (``dv/formal/cacq``) at a depth
of four entries with 8-bit sequence numbers as data. The harness asserts that
the entries leave in the order in which they entered, that the level equals
entries in minus entries out, and that ``in_ready`` is low exactly when four
entries are held. The proof is unbounded (``abc pdr``).

The following are not covered by a test: a cell that saturates (it cannot
be reached, see Arithmetic rules), two
correlation jobs of one plane whose output beats follow each other without a
gap (the exponent bypass in the accumulator, which the current engine never
produces), and fine acquisition jobs competing for the engine.
