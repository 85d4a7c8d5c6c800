FFT engine (``itz_fft``)
========================

``itz_fft`` computes the transforms defined under "FFT arithmetic" in the
interface specification for two clients, the coarse search (``a``) and fine
acquisition (``f``). One radix-4 butterfly takes four complex samples per
cycle. Between passes the data sit in two ping-pong memory sets of four
single-port banks each (``itz_ram_1rw``, 4,096 x 36, I in the upper 18
bits). A pass reads one set and writes the other. The first pass takes its
butterflies straight from the input stream and the last pass sends them to
the output stream, so a job has no separate load or unload pass.

Jobs
----

A client requests a job with ``job_valid`` and the fields below, which it
holds until ``job_ready``. A request is never withdrawn, also not by an abort
(see FFT clients in the internal interfaces document). The engine accepts a
job only when it is idle, which includes the cycle in which ``done`` of the
previous job pulses.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``job_log2n``
     - L, from 6 (64 points) to 14 (16,384 points)
   * - ``job_batch``
     - Number of transforms B, from 1 to 256, with B x 2^L at most 16,384.
       The value 0 is illegal.
   * - ``job_inverse``
     - 1 for the inverse transform

Illegal fields are caught by an assertion and are not checked by the
hardware. While ``rst_n`` is low every ready, valid and ``done`` output of the
engine is low, and a job offered during reset is accepted in the first
cycle after it. The input and output beats follow the stream order of the
interface specification, ``out_exp`` carries the job exponent on every beat
and ``out_last`` marks the last beat. ``done`` pulses in the cycle after the
last output beat is accepted.

Passes and memory
-----------------

A job of N = 2^L points has P = ceil(L/2) passes of C = B N / 4 beats each.
Pass q writes set q mod 2 and reads set (q - 1) mod 2. Beat c of a pass with
span S = 2^s handles the butterfly whose first position ``base`` is c with
two zero bits inserted at bit s. Its lane k is position ``base + k S``. Pass 0 has
s = L - 2, which makes its beats exactly the input beats. Each later pass
lowers s by 2, or by 1 after a radix-2 first pass, and the last pass has
s = 0, so its beat c carries positions 4c to 4c + 3 as the output stream
requires.

Position p (14 bits, transform t at ``t N + i``) is stored in bank
``(sum of the base-4 digits of p) mod 4`` at word ``p >> 2``. The four lanes
of a radix-4 beat differ in one base-4 digit, which takes the values 0 to 3,
so they land in four different banks. In the radix-2 first pass (odd L) the
span is odd. Lane 1 then adds 2 to one digit and lane 2 adds 1 to the next,
so the bank offsets are 0, 2, 1 and 3. Batched transforms only add a
constant to the higher digits. Every cycle therefore has one read per bank
of the read set and one write per bank of the write set, for every N and
batch.

Pipeline
--------

The read of a beat is issued in cycle 0 and its result is written 7 cycles
later. Each multiplier and each adder stage has its own register.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Data path
     - Twiddle path
   * - 0
     - Bank read (input beat held in pass 0)
     - Twiddle indices m k for the three lanes
   * - 1
     - Bank-to-lane crossbar
     - Coarse and fine table lookup
   * - 2
     - Pass shift with rounding
     - Table product, four 18 x 18 multipliers per lane
   * - 3
     - First butterfly adders
     - Product rounding
   * - 4
     - Second butterfly adders
     - Quarter-turn rotation, conjugate for the inverse
   * - 5
     - Twiddle product, four 18 x 18 multipliers per lane
     -
   * - 6
     - Product add and rounding
     -
   * - 7
     - Bank write or output buffer, magnitude of I and Q
     -
   * - 8, 9
     - Maximum over the beat, then over the pass
     -

Lane 0 never needs a twiddle and bypasses the multipliers. Lanes 1 to 3
always pass through them, because the product by w(0) returns y unchanged.
The first read of the next pass comes 11 cycles after the last read of a
pass. By then the last write has landed and the pass maximum has set the
next shift, so no read of a pass can reach a word before the previous pass
has written it.

Timing
------

A pass takes C cycles plus 10 idle cycles before the next one. The last pass also waits for the output buffer
to drain. The figures below were measured by ``make unit U=fft`` with no
backpressure, from the job handshake to ``done``.

.. list-table::
   :header-rows: 1

   * - Job
     - Cycles
     - Target
   * - 64 points
     - 80
     -
   * - 2,048 points
     - 3,134
     - 3,300
   * - 16,384 points
     - 28,744
     -
   * - 24 x 64 points
     - 1,184
     -

The last pass issues a read only while the 16-beat output buffer has room
for every beat in flight, so output backpressure holds the pass without
stalling the pipeline.

Arbitration
-----------

Client ``a`` wins when both clients request a job. A counter records the
``a`` jobs granted while an ``f`` job waits, and after four of them the
``f`` job is granted. The counter clears when ``f`` is granted or no longer
waits. A job is never preempted.

Abort
-----

``job_abort`` is taken from the client that owns the running job. It is
ignored while the engine is idle or serving the other client, so it never
ends a job that waits for its grant. On an abort
the engine stops issuing reads and accepting input, lets the beats in flight
finish for 12 cycles, discards the output buffer and pulses ``done``. Passes
that have not started are not run. A beat that completes its handshake in
the abort cycle counts as transferred, and ``out_valid`` stays low from the
next cycle on.

Transform size
--------------

The size of the memory follows from ``ITZ_FFT_LOG2N_MAX`` in
``rtl/itz_defs.vh``, the log2 of the largest transform. It is 14 unless it is
defined ahead of that file, and it must be even, because the bank of a
position is the sum of its base-4 digits. Every bank holds
``2^(ITZ_FFT_LOG2N_MAX - 2)`` words, and the positions, bins, bank addresses
and beat counts inside the unit are as wide as that size needs. A batch may
hold ``2^ITZ_FFT_LOG2N_MAX`` points. The bins on ``out_index`` are zero above
bit ``ITZ_FFT_LOG2N_MAX - 1``. The twiddle tables keep the step of 16,384
points at every size. The index of a smaller transform is scaled up to that
step, so its low bits are constant and synthesis removes what they feed.

The four lanes and the eight banks are not reduced. Every beat reads one word
from each bank of one set and writes one word into each bank of the other,
and the bank of a position is the sum of its base-4 digits, so fewer lanes
would need another bank schedule.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full size
     - 256 points
   * - ``ITZ_FFT_LOG2N_MAX``
     - 14
     - 8
   * - Largest transform and batch
     - 16,384 points
     - 256 points
   * - Bank
     - 4,096 x 36
     - 64 x 36
   * - Bank address, position
     - 12 bits, 14 bits
     - 6 bits, 8 bits

The other units of ``itz_gnss`` keep the full size, so in a build with a
smaller ``ITZ_FFT_LOG2N_MAX`` a job with L above it or ``B x 2^L`` above
``2^ITZ_FFT_LOG2N_MAX`` is illegal. The hardware does not check either, and
the bound assertions check only the limits of the full size. I and Q keep 18
bits at every size. The unit stays above 40,000 cells at 256 points, so it is
laid out at full size by its sub-modules (``doc/units/timing.rst``, Layout).

Verification
------------

``make unit U=fft`` generates vectors with ``dv/tb/fft/gen_vectors.py``
from the bit-accurate model and runs the testbench in Verilator with the
assertions bound. Every output beat is compared bit for bit with the model,
including ``out_index``, ``out_exp`` and ``out_last``.

.. list-table::
   :header-rows: 1

   * - Phase
     - Jobs
   * - Cycle counts
     - 64, 2,048 and 16,384 points and 24 x 64 points, forward, no
       backpressure
   * - Backpressure
     - 64, 128, 2,048, 8,192 and 16,384 points forward and inverse, 24 x
       64, 64 x 256 and 7 x 512 points, constant, impulse and full-scale
       input, random input and output backpressure
   * - Abort
     - Abort during input, during a middle pass, during output and in a
       batch, each followed by a normal job
   * - Two clients
     - Ten ``a`` jobs and three ``f`` jobs requested back to back. The
       testbench checks the arbitration rule at every grant and requires
       that a waiting ``f`` job is seen behind four ``a`` jobs.
   * - Reset
     - ``rst_n`` asserted during a middle pass and during the output pass
       of a 2,048-point job. The next job is offered during reset and must
       be accepted in the first cycle after it.

The assertions in ``dv/sva/itz_fft_sva.sv`` check that no bank sees a read
and a write in one cycle, that reads and writes always use all four banks
of one set, that every bank word is read only after the previous pass of
the same job wrote it, and that no word is written twice in one pass. They
also check the client handshakes, among them that each client holds a job
request and its fields until the grant (``a_a_job_hold`` and
``a_f_job_hold``), the job fields, the input bound
(``|I|, |Q| < 2^14``), the output buffer and that no handshake output is
high during reset.

Two SymbiYosys proofs cover the bank schedule. ``make formal`` runs both,
and you can run one by hand from ``dv/formal/fft`` with ``sby -f -d
../../../build/fft/formal/fft_prove fft.sby prove``.

.. list-table::
   :header-rows: 1

   * - File
     - Property
     - Result
   * - ``fft_map.sby``
     - For every beat count and every span that occurs, the four bank words
       of a beat decode by the digit-sum rule to the four positions of that
       beat, one per bank.
     - Proved (k-induction, combinational)
   * - ``fft.sby``
     - On the sequencer with 64-point jobs and free job requests, input
       valid, output pops and aborts, a read of a set only occurs in the
       pass after the one that filled it, and only after every beat of that
       pass was written. Every bank word is read only in the pass after the
       one that wrote it and is written at most once per pass. The output
       buffer never holds more than 16 beats.
     - Proved, unbounded (k-induction with strengthening invariants)

Together, the two proofs mean that no read of a pass reaches a word before
the previous pass has written it, for back-to-back jobs, stalls and aborts
in any pass. The sequencer proof is limited to 64 points in one transform,
the smallest size. ``doc/units/formal.rst`` lists the invariants, the cover
points and the run times. In simulation the assertion
``a_read_after_write`` checks the word property for every bank word of
every job, ``a_write_once_per_pass`` the single write, and
``a_read_after_pass_written`` the same counting rule as ``fft.sby``.

Known limitations
-----------------

- ``job_batch`` of 0 and other illegal job fields are caught only by
  assertions.
- An abort skips the passes that have not started, which is not visible at
  the ports except as an earlier ``done``.
