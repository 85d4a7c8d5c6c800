Internal interfaces
===================

The units talk through the buses below. Every bus is synchronous to ``clk``.
A ``valid``/``ready`` pair transfers in a cycle where both are high, and a
source holds its payload stable while ``valid`` is high and ``ready`` is low.
Tap accumulators are packed with tap ``t`` I in ``[56t+27:56t]`` and Q in
``[56t+55:56t+28]``. Dumps carry five taps (0 very early, 1 early, 2 prompt,
3 late, 4 very late); fine dumps carry three (0 early, 1 prompt, 2 late).

Sample path (``itz_fe``)
------------------------

``smp_valid`` pulses once per accepted sample with the requantized sample on
``smp_i`` and ``smp_q``. ``smp_count`` is the number of samples accepted
since enable, so during a ``smp_valid`` cycle it equals the index of that
sample, and it increments in the next cycle. The ring word holding samples
``8w`` to ``8w+7`` is written at the same clock edge that makes ``smp_count``
reach ``8w+8``, so a read of word ``w`` may be issued in any cycle where
``smp_count >= 8w+8``. ``smp_count`` includes a strobe's sample fewer than 12 cycles after
``fe_strobe``. ``ring_rd_data`` is valid in the cycle after
``ring_rd_en``. Read and write never conflict (1R1W banks).

Snapshot port (``itz_rsmp``)
----------------------------

``snap_rd_data`` is valid in the cycle after ``snap_rd_en``. The coarse
search owns the read port while it is busy, and a capture is refused while a
search is busy, so the two never meet. ``snap_busy`` is high during capture.
``snap_done`` and ``snap_refused`` are one-cycle pulses.

Code read service (``itz_code``)
--------------------------------

Clients 0 to 7 are the lanes, 8 the coarse search, 9 symbol sync. A client
holds ``rd_req`` with its slot and start chip until ``rd_ack`` pulses. In the
ack cycle the shared response is valid: ``rd_window`` bit ``k`` is chip
``(chip + k) mod len`` of the slot (1 means -1), ``rd_len`` is the slot
length, ``rd_boc`` the subcarrier flag, ``rd_sec_len`` and ``rd_sec_mask``
the secondary code. ``rd_chip`` must be below the slot length, and
``rd_sec_mask`` bits at and above ``rd_sec_len`` are undefined. Requests are
served round robin. The worst-case latency
from request to ack is stated in the ``itz_code`` unit document. Code loading
uses ``wr_valid`` (held until ``wr_ack``, one cycle, with ``wr_err`` high when
refused). ``wr_kind``: 0 data word (``wr_index`` = 32-chip word pointer), 1
length and BOC flag, 2 generate (``wr_data[9:0]`` G2 state), 3 secondary
length, 4 secondary mask word (``wr_index`` 0 to 3).

FFT clients (``itz_fft``)
-------------------------

Client ``a`` is the coarse search and client ``f`` fine acquisition. A job is
requested with ``job_valid``/``job_ready`` and its size, batch count and
direction. ``job_log2n`` is L (6 to 14). ``job_batch`` is the number of
transforms B (1 to 256, with B 2^L at most 16,384), and 0 is illegal.
Input beats follow on ``in_valid``/``in_ready`` and output beats on
``out_valid``/``out_ready`` in the stream order of the interface
specification. ``done`` pulses once per job after its last output beat is
accepted. ``done`` and ``job_ready`` of the next job may be high in the same
cycle.

A client never withdraws a request. Once it raises ``job_valid`` it holds
``job_valid`` and the job fields until ``job_ready``, also when it must abort.
An input beat on ``in_valid`` is held in the same way until ``in_ready`` or
until the ``job_abort`` of its job. The engine grants a job in the cycle where
``job_valid`` and ``job_ready`` are both high, and from the next cycle the job
is running. ``job_abort`` is a one-cycle pulse that applies only to the running
job of the client. The engine ignores it while it is idle, which includes the
grant cycle, and while it serves the other client. A client that aborts
before its job is granted therefore keeps offering the job and its input
beat, and it ends the job with one ``job_abort`` after the grant. The client
sends no further input after ``job_abort``. The engine drops the job: beats in
flight finish, no further pass runs, ``out_valid`` is low from the cycle after
``job_abort``, and ``done`` pulses. A beat whose handshake completes in the
abort cycle counts as transferred.

Arbitration happens at job boundaries. The coarse search has priority, and at most four coarse jobs are granted
while a fine job waits.

Candidates (``itz_cacq`` to ``itz_facq``)
-----------------------------------------

``cand_valid``/``cand_ready`` with the 384-bit candidate record of the
interface specification. Each candidate is presented exactly once.

Channel ownership (``itz_host`` and ``itz_facq``)
-------------------------------------------------

``claim_req`` is a one-cycle pulse. Exactly two cycles later ``claim_grant``
pulses with ``claim_ch`` and ``claim_tag``. ``claim_ch = 63`` means that no
channel was free. A granted channel is in the fine state. ``return_valid``
pulses with the channel and the tag from its claim. One cycle later
``return_ok`` pulses high when the return was accepted (the channel is free
again) and stays low when it was ignored (stale tag). ``revoke_valid`` pulses
when the host releases a channel in the fine state.

Commits (``itz_host`` to ``itz_loop``)
--------------------------------------

``commit_valid``/``commit_ready`` with kind (1 start, 2 update, 3 stop), field
mask and all shadow fields. Exactly one ``commit_done_valid`` pulse follows
each accepted commit: when its fields took effect (``commit_done_sample`` is
the boundary sample), or when it was cancelled because the channel stopped
(``commit_done_cancelled``). A start is done when the lane command has been
sent, a stop when the channel has stopped. For an update,
``commit_done_sample`` is the ``dump_sample`` of the dump at whose boundary
the fields took effect. For a start or a stop it is zero.

Lane commands (``itz_loop`` to ``itz_trk``)
-------------------------------------------

``cmd_valid``/``cmd_ready``. ``cmd_kind``:

- Start: writes the whole context of an idle channel (mode, slot, integration
  length, spacing, carrier and code NCO terms and phases, secondary index) and
  its first sample ``cmd_start``. The channel's generation tag increments.
- Update: answers one dump of generation ``cmd_gen``. Fields named by
  ``cmd_mask`` are applied at the sample of the next dump boundary after that
  dump. Code phase and carrier phase fields are steps added to the NCO phases.
  ``cmd_null`` means nothing changes. An update with a stale generation
  changes nothing. Every dump is answered by exactly one update.
- Stop: the channel stops at its next block boundary and its generation tag
  increments. A stop of an idle channel is answered with ``stop_valid``
  (reason 0).

A mode change applied by an update increments the generation at the end of
the block that applied it, and the dump at that boundary carries the old
generation. A start to a running channel stops it first (``stop_valid``,
reason 0) and is held with ``cmd_ready`` low until then. The code phase step
of an update (``cmd_code_chip`` and ``cmd_code_frac``) is a 44-bit two's
complement step in 2^-32 chip, added modulo the slot length, with a magnitude
below the slot length. A code period must be longer than 512 samples, the
code rate at most 0.24 chip per sample, and an integration at most 20 ms.

Dumps (``itz_trk`` to ``itz_loop``)
-----------------------------------

``dump_valid``/``dump_ready``. ``dump_sample`` is the index of the first
sample after the integration, ``dump_gen`` the channel's generation at the
dump. ``dump_code_frac`` is the whole 64-bit code chip fraction at the
start of the boundary sample, after an update that applies there. The loop
engine uses it to find the exact switch boundary of a handover.
``dump_boc`` is the subcarrier flag of the slot that the dump was
correlated with, which selects the loop set of a handover.
``dump_epoch_next`` is 1 when the next count end after the boundary is a
code epoch, which is always the case outside quarter mode (fine mode of a
4,092-chip slot, ``itz_trk`` unit document). A full dump
path holds the lane before it writes the dump.

Stops (``itz_trk``)
-------------------

``stop_valid`` pulses once when a channel stops for any reason (``stop_reason``
0 command, 1 overrun). ``chan_active`` has a bit per running channel and
``slot_busy`` a bit per slot named by a running channel. A start is taken
only after the previous use of the channel has stopped, so ``chan_active`` is
low for at least one cycle between two uses. Fine acquisition relies on this
to drop the stop of a channel's previous use.

Fine starts, fine dumps and handover (``itz_facq`` and ``itz_loop``)
---------------------------------------------------------------------

``fst_valid``/``fst_ready`` asks the loop engine to start channel ``fst_ch``
in fine mode at ``fst_start`` with the given code phase and carrier frequency,
loops open, 1-period dumps. The loop engine adds the carrier-aided code rate.
Every dump of a channel in fine mode is forwarded on ``fdump_valid`` (no
backpressure; fine acquisition must accept one every cycle).
The fine-mode taps sit at -1/2, 0 and +1/2 chip, and the first dump ends at
the first code epoch after ``fst_start``, or for a 4,092-chip code at the
first of chips 0, 1,023, 2,046 and 3,069 after it. ``ho_valid``/``ho_ready`` carries a
handover. ``ho_code_step`` is a code phase step in 2^-24 chip,
``ho_carr_rate`` is in 2^-64 cycle per sample squared, ``ho_carr_freq`` in
2^-64 cycle per sample, and ``ho_carr_phase`` is zero. On pass, the loop engine loads
its own state, answers the channel's next dump with an update that switches it
to track mode with the handover values extrapolated to the boundary where that
update applies, and sends ``bitsync``. On fail it stops the channel.

Prompt outputs (``itz_loop`` to ``itz_sync``)
---------------------------------------------

``prompt_valid`` pulses for every dump of a channel in track or hold mode,
with the prompt sums, the boundary sample, the integration length and the
channel's code slot (``prompt_slot``, the slot the dump was made with).
``bitsync_valid`` comes with a prompt pulse of the same channel and gives in
``bitsync_edge`` the number of code periods from that dump's boundary to the
next bit edge. ``chan_status`` has 16 bits per channel: [1:0] mode, [2]
active, [3] PLL lock, [4] code lock, [5] cycle slip in the last update,
[15:8] C/N0 in dB-Hz.

Epoch latch (``itz_meas`` and ``itz_trk``)
------------------------------------------

``epoch_post_valid`` pulses for one cycle with ``S_e``, which is never below
``smp_count`` in that cycle. Two posts are at least 6 cycles apart, because
``itz_meas`` drops ticks until the last record of an epoch is taken, and that
record follows ``epoch_mask_valid``, two cycles after the post, by at least
two cycles. The dispatch bound of the lane scheduler relies on this spacing.
A post before the previous epoch completed replaces its mask. ``itz_trk``
answers with one
``epoch_mask_valid`` pulse (channels active at ``S_e``) and then one
``latch_valid`` pulse per channel of that mask, with ``latch_ok`` low when
the channel stopped before it reached ``S_e``. ``latch_rd_data`` (valid the
cycle after ``latch_rd_en``) holds [31:0] code fraction, [43:32] code chip,
[50:44] secondary index, [52:51] mode, [95:64] carrier phase, [127:96]
carrier cycles, [191:128] carrier frequency, all at the start of ``S_e``.
Bits [63:53] read zero.

Records
-------

``rec_valid``/``rec_ready`` with a 256-bit record. ``itz_host`` drops
measurement records when that ring is full and keeps ``meas_rec_ready`` high.
