Symbol sync (itz_sync)
======================

``itz_sync`` turns the prompt sums of channels in track or hold mode into
soft navigation symbols and writes them as navigation records. A prompt
enters an 8-entry event FIFO and one sequencer handles it in 6 cycles: it
reads the channel's sync state (one ``itz_ram_1rw`` word of 586 bits),
updates bit or secondary-code sync and the running bit sum, and writes the
state back. A second RAM (``itz_ram_1r1w``, 64 x 107 bits) holds the
secondary code of each channel's slot. Completed symbols are collected eight to a group. Each channel
has four group slots in a symbol RAM (``itz_ram_1r1w``, 256 x 128 bits, so
48 x 32 symbols of 16 bits) and a header RAM (256 x 85 bits) holding the
symbol count, the symbol number, the start sample and the edge source. The
group RAMs, the per-channel group counts and the output stage sit in
``itz_sync_fifo``. The output stage reads the oldest complete group of a
channel, picked round robin, into the 256-bit record register.

Configuration (cfg_sync)
------------------------

``cfg_sync`` is the ``SYNC_CFG`` register, whose fields are given in the
register map of the interface specification. Bits [7], [17:12] and [31:29]
are not used. Each channel's slot arrives with its prompts
(``prompt_slot``), and ``prompt_locked`` is the PLL lock of the loop update
that sent the prompt.

Bit synchronization
-------------------

Each channel counts boundaries modulo 20 code periods: a prompt of
integration length ``L`` moves the position ``p`` by ``L``. When the sign of
prompt I differs from the previous prompt, the counter of the boundary
between the two (the previous position) increments, saturating at 63. The
leader, its position and the runner-up are kept up to date with each count.
Sync is declared when the leader exceeds the runner-up by the configured
lead, and the leader's position becomes the bit edge. A prompt with
``bitsync_valid`` sets the edge directly to ``p + bitsync_edge`` (modulo 20)
and marks the channel's records as fine-acquisition edges. An edge declared
from signs, also after a loss, clears the mark. Integration
lengths of 1, 2, 4, 5, 10 and 20 periods work as long as the edges fall on
dump boundaries.

After sync the prompt I values are summed from the next edge. At each edge
the sum gives a soft symbol ``sat16(sum >>> h)``, its start sample is the
boundary sample at the previous edge, and symbols are numbered from 0 for
the first complete bit after sync. The histogram is not cleared until the
channel stops.

The histogram keeps counting after sync, so the declared edge is checked
with every sign change. While bit sync holds, a count that reaches 63 halves
every count (rounded down), together with the leader and runner-up values,
so old evidence fades and a moved edge is found within a bounded time. The
halving comes before the loss check of the same prompt. Bit
sync is lost when the leader is at another position than the declared edge
and exceeds the count at the edge by at least the configured lead. This
applies to edges from a handover as well, and a lead of 0 disables the
check. On a loss the partial bit sum is dropped (a bit that the prompt of
the loss completes is still delivered), and the ordinary decision
above declares the new edge as soon as the leader exceeds the runner-up by
the lead, normally on the next prompt. Symbol numbers go on from the last
symbol before the loss.

Secondary-code synchronization
------------------------------

The correlator does not remove the secondary code (see the ``itz_trk``
unit document), so on a slot with a secondary code each prompt of a
one-period integration carries the signal's own secondary chip times the
data sign. This unit finds the code phase in the prompt signs, removes the
chips and sums one symbol per secondary period. The lock does not depend on
the channel's secondary index, and because one prompt stands for one code
period, a channel on such a slot must use an integration length of one
period.

When enabled, the unit reads the mask and length of each channel's slot
through client 9 of the code read service and keeps them in the mask RAM.
A prompt whose channel has no valid entry for its ``prompt_slot`` asks for
one, and the fetches are served one at a time, lowest channel first. Until
the entry is written, the channel's prompts take the bit-sync path, so a
``bitsync_valid`` on the first prompt of a track run is not lost. An entry
is dropped when the channel stops, when its slot changes and when the
enable is cleared, so a code reloaded into the code memory is read again on
the next track run. A channel whose slot has a secondary code of length 0
keeps bit sync. Otherwise secondary sync replaces bit sync for that
channel, and its history starts empty on the first prompt that sees the
code.

For a code of ``S`` chips (mask bit 1 means -1) each channel keeps the last
``S`` prompt signs ``H`` (newest in bit ``S - 1``). Once ``S`` prompts have
been seen since the history started, every prompt of a channel without lock
is a test of whether it is the prompt of index ``S - 1``. ``H`` then holds
one whole secondary period, in which the data bit cannot change, so it must
equal the mask or its inverse. The test is a hit when the number of bits in
which ``H`` and the mask differ is at most the mismatch limit, or at least
``S`` minus it (inverted data).

The tests are counted in rounds of ``S``, so every index is tested once per
round on a window of one whole period. Each channel keeps the number of
tests in the current round, the number of hits in it (0, 1, or 2 for two or
more) and a candidate index. A hit sets the candidate to ``S - 1``, and
every other prompt advances it by one modulo ``S``. The ``S``-th test ends
the round. With exactly one hit the channel locks at the candidate, which
is the secondary index of that last prompt. With no hit, or with two or
more, a new round begins on the next prompt. A round that has not ended is
dropped with the rest of the secondary state when the channel stops, its
slot changes or the enable is cleared.

The earliest lock comes on prompt ``2S - 1``, counting the first prompt
that sees the code as prompt 1, and noise-free signs never lock a wrong
index. A lock within ``S`` prompts cannot be had with unknown data, because
the first ``S`` prompts give a whole-period window for one index only. A
round has a second hit without noise only when a window across a data
change lies within the limit of the mask or its inverse, and the next round
normally has other data. Data that repeats such a window in every round
(alternating bits, for some codes) keeps the channel from locking. A code
with another cyclic shift that lies within the limit of the mask or its
inverse (every code of two chips, and periodic codes) never locks on
constant data, and with data only in a round where a data change turns the
window of that shift into a miss. No code locks with a limit of
``(S - 1) / 2`` or more, because every test then hits.

After lock each prompt I is multiplied by its chip (-1 for mask bit 1)
before it is summed, and a symbol ends with the prompt of index ``S - 1``.
The sum starts clear at lock and takes prompts from index 0 on, so a lock
at index ``S - 1`` sums from the next prompt and a lock at another index
skips the rest of that secondary period.

At the end of every symbol ``H`` holds exactly the prompts of that symbol
and is compared with the mask again. A symbol disagrees when its mismatch
count lies above the limit and below ``S`` minus the limit. The lock is
lost after ``n`` consecutive disagreeing symbols, where ``n`` is the loss
count of ``cfg_sync`` (1 to 7). A loss clears the round and hit counts and
keeps the history, so the next prompt begins a new round and a new lock can
come on the ``S``-th prompt after the loss. The symbol that completes the
count is still delivered.

Sync status and loss events
---------------------------

The unit keeps three flags per channel in flops, updated at the end of each
prompt's job and cleared when the channel's stop is processed. They are
read through ``CH_STATUS`` bits 11 to 13.

.. list-table::
   :header-rows: 1

   * - ``sync_status`` bit
     - ``CH_STATUS`` bit
     - Set while
   * - ``3c``
     - 11
     - bit sync holds on a channel without secondary code
   * - ``3c + 1``
     - 12
     - secondary-code lock holds
   * - ``3c + 2``
     - 13
     - a bit-sync or secondary-code loss occurred since the channel started

``sync_lost`` pulses for one cycle for every loss, on any channel, and
drives interrupt source 17. A loss closes the channel's partial group as a
stop does (below), because the symbols after the new edge do not follow on
from the group's start sample.

Navigation records and FIFOs
----------------------------

A record is written when a group has 8 symbols, in the navigation record
format of the interface specification. When a channel stops, its partial
group is closed with the symbols it has (1 to 7) and its sync state is
cleared. Symbol slots beyond the count of a closed group are zero. A channel's FIFO holds 32 symbols, 4 groups. While ``rec_ready``
is low, records wait and groups fill. A symbol that completes while the
channel's four groups are full is dropped: ``drop_count`` of the channel
increments (saturating at 255) and ``dropped`` pulses for one cycle. The
dropped symbol keeps its number, so the gap shows in the next record.

The sequencer must never find the event FIFO full. At most one prompt
arrives per loop-engine job and a job lasts at least 6 cycles, which the
FIFO depth covers for bursts of null-answered transition dumps. An
assertion checks it.

Reads before the first write
----------------------------

The RAMs are not reset, and each read that can meet a never-written row is
guarded by reset flops.

.. list-table::
   :header-rows: 1

   * - Instance (below ``itz_gnss``)
     - Read
     - Why it is harmless
   * - ``u_sync.u_state_ram``
     - State word of a channel before its first state write
     - A channel's ``written`` flag is set by its first state write. The
       sequencer loads an all-zero state instead of the read data while the
       flag is clear.
   * - ``u_sync.u_mask_ram``
     - Mask row of a channel, read with every prompt
     - The loaded mask and length are forced to zero unless the channel's
       entry is valid for the prompt's slot. The valid flags are reset and are
       set only by a completed fetch.

The symbol and header RAMs are read only for a group that was written,
because the group count of the channel is reset.

Verification
------------

``make unit U=sync`` runs ``dv/tb/sync/tb_itz_sync.sv`` with the assertions
of ``dv/sva/itz_sync_sva.sv``. It runs seven groups, and you can run one of
them alone with ``scripts/run_tests.sh sync:<group>``: ``bit_sync``,
``moved_edge``, ``ring_full``, ``secondary``, ``secondary_data``,
``lowcn0`` and ``reset``. All groups except ``secondary_data`` and
``lowcn0`` draw their own noise (one third of the signal amplitude per
period) and, for bit sync, random data bits, compute every expected soft
symbol from their own sums, and check each record's symbols, edge flag,
order and numbering. ``secondary_data`` and ``lowcn0`` compare the unit
with the model (below).

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - bit sync from signs, 1 ms prompts, edge at period 7, lead 6
     - 56 symbols in 7 records, none missing
   * - bit sync from signs, 4 ms prompts, edge at period 12
     - 40 symbols, none missing
   * - edge from a handover (``bitsync_edge``), edge flag set
     - 16 symbols in 2 records
   * - stop of two channels
     - partial record of 2 symbols, all symbols delivered
   * - ring full (``rec_ready`` low), then drained
     - 11 symbols dropped and counted, 32 held and delivered, gap in the
       numbering equal to the drop count
   * - secondary code of 25 chips from slot 12, start index 9
     - 25 symbols, none missing
   * - two channels interleaved, one on slot 12 (25 chips), one on slot 21
       (NH20 code, 20 chips), 700 prompts each
     - 25 and 32 symbols, none missing, each slot read through client 9
   * - bit edge moved from period 7 to period 16 at period 416 of a
       2,000-period run, 1 ms prompts, lead 6
     - one ``sync_lost`` pulse, status 101 (bit sync held, loss seen), at
       least 25 symbols on the new edge, symbols of both edges equal to the
       sums of their prompts, numbering without gaps, status 000 after the
       stop
   * - secondary code of 25 chips slips by 7 chips after 300 prompts, loss
       count 2
     - one ``sync_lost`` pulse, status 110, at least 18 symbols on the new
       code phase, status 000 after the stop
   * - secondary search across data changes on up to 16 channels at once
       (``secondary_data``, below)
     - every record, status and ``sync_lost`` pulse equal to the model
   * - prompts at 25 and 30 dB-Hz on up to 11 channels at once, with moved
       edges, a secondary slip and removed signals (``lowcn0``, below)
     - every record, status and ``sync_lost`` pulse equal to the model,
       each true loss within its bound
   * - reset in the middle of traffic, a prompt in the first cycle after it
     - outputs idle in reset, 32 symbols on a new channel, none missing

Apart from the two secondary-coded channels and the ``secondary_data`` and
``lowcn0`` groups, the tests run one channel at a time. The last run gave 40
symbols on the moved edge and 24 after the secondary slip.

Secondary search across data changes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The ``secondary_data`` group drives the secondary-code search with a data
bit that changes within it, and compares every status, ``sync_lost`` pulse
and record with ``dv/tb/sync/sync_model.py`` as ``lowcn0`` does (below).
``dv/tb/sync/gen_vectors.py`` writes the prompts, 16 channels at a time,
each channel stopped before the next 16 start. Every prompt of a channel
takes the sign of its chip times the data bit of its secondary period. The
generator also checks the model against the signal and fails when a model
lock lies on another index than the signal's, or when a first lock or a new
lock after a loss comes late on noise-free signs.

.. list-table::
   :header-rows: 1

   * - ``cfg_sync``
     - Channels
     - Model locks
   * - limit 0, loss count 2, ``h`` = 4
     - Five-chip code 0x03 of slot 5 at 45 dB-Hz (noise-free signs): every
       start phase of the first prompt that sees the code with every
       pattern of the data bits of the first eight secondary periods (1,280
       channels), and eight channels whose code slips by 1 to 4 chips after
       100 prompts
     - every first lock on prompt 9, every new lock 5 prompts after the
       loss, none at a wrong index
   * - limit 3, loss count 2, ``h`` = 3
     - 25-chip code of slot 12 at 27 dB-Hz: every start phase with each of
       the six patterns of the first three data bits that change (150
       channels), and four channels at 30 dB-Hz whose code slips by 7, 13,
       18 and 24 chips after 150 prompts
     - first locks on prompt 49 (one on prompt 74), every new lock 25
       prompts after the loss, none at a wrong index
   * - limit 0, loss count 2, ``h`` = 4
     - Two-chip code 0x2 of slot 2 at 45 dB-Hz, two channels without data
       and four with random data
     - none without data, and at the right index on every channel with
       data (three on prompt 5, one on prompt 7)
   * - limit 13, loss count 2, ``h`` = 3
     - 25-chip code at 45 dB-Hz, three channels
     - none

``scripts/run_tests.sh sync:secondary_data`` drives 72,340 prompts and
checks 1,531 records and 12 losses in 3 CPU seconds.

Low signal level
^^^^^^^^^^^^^^^^

The ``lowcn0`` group compares the unit with a model of this document,
``dv/tb/sync/sync_model.py``. Before the run, ``dv/tb/sync/gen_vectors.py``
draws the prompts of several channels at once (``dv/tb/sync/signals.py``)
and writes each prompt with the status and the number of ``sync_lost``
pulses that the model expects after it, followed by the records that the
model expects. The testbench checks the channel's ``sync_status`` bits and
the ``sync_lost`` pulses after every prompt and every field and symbol of
every record. After a signal change it also checks that the loss comes
within the bound below.

The prompts assume a locked carrier. Prompt I is ``A d c + n``, where ``d``
is the data bit, ``c`` the secondary chip, ``n`` is Gaussian with standard
deviation ``sigma`` and ``A^2 / sigma^2 = 2 (C/N0) T``. C/A channels have 1
ms prompts and 20 ms bits, and start from signs or from a handover edge.
Channels with the 4 ms memory code of slot 12 have one prompt per code
period, its 25-chip secondary code and one data symbol per secondary period
(except one channel without data). Data and noise come from fixed seeds.

.. list-table::
   :header-rows: 1

   * - ``cfg_sync``
     - Channels
   * - lead 6, loss count 2, limit 3, ``h`` = 3
     - C/A at 25 and 30 dB-Hz, each from signs and from a handover edge.
       Secondary code at 25 and 30 dB-Hz. At 30 dB-Hz, C/A with the edge
       moved by +9 periods and by -1 period halfway through, and C/A with
       the signal removed halfway. Secondary code at 25 dB-Hz with the signal
       removed halfway. Strong prompts whose sign changes bring the count of
       a second position to 63 exactly 6 above the edge count.
   * - lead 4, loss count 1, limit 3, ``h`` = 1
     - C/A at 25 dB-Hz from signs and at 30 dB-Hz from a handover edge.
       Secondary code at 25 and 30 dB-Hz, and at 30 dB-Hz with a slip of 7
       chips and with the signal removed halfway.
   * - lead 3, loss count 7, limit 3, ``h`` = 3
     - C/A at 25 dB-Hz from signs and from a handover edge, at 30 dB-Hz from
       signs. Secondary code at 25 dB-Hz, and with the signal removed
       halfway.
   * - lead 10, loss count 3, limit 3, ``h`` = 3
     - C/A at 25 dB-Hz from signs and from a handover edge. Secondary code
       at 25 dB-Hz with and without data.

Each phase lasts 20 s of signal in ``sync:lowcn0``, which runs in CI as
part of the ``sync`` unit test, and 200 s in ``sync:lowcn0_long``, which
does not.

.. list-table::
   :header-rows: 1

   * - Command
     - Prompts
     - Records
     - Losses (model and unit)
     - Mismatches
     - Wall time
   * - ``scripts/run_tests.sh sync:lowcn0``
     - 336,580
     - 1,940
     - 29
     - 0
     - 10 s
   * - ``scripts/run_tests.sh sync:lowcn0_long``
     - 3,351,580
     - 18,039
     - 135
     - 0
     - 105 s

The sequences reach losses of bit sync from signs and from a handover
edge, a loss on a prompt that completes a bit, a halving that hides a loss
the unhalved counts would show, edges declared again after a loss, records
from a new edge on a channel whose first edge came from a handover, a
handover edge at the end of its own prompt, saturated symbols, secondary
locks on normal and inverted data at index ``S - 1`` and before it, search
rounds without a hit, disagreement runs that break, and secondary losses and
the locks after them. The ``secondary_data`` sequences add rounds with two
or more hits. ``gen_vectors.py`` prints how
often the model meets each of them. They do not use ``cfg_sync[6]``,
integration lengths above one code period, slot changes or a full ring.

False-loss rate and true-loss delay
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The requirements state no false-loss rate. The figures below come from the
model with the prompts described above, so they hold for the unit as far as
it matches the model. They do not include carrier phase error, cycle slips
or C/N0 that changes over time. The reset value of ``SYNC_CFG`` is 0, which
disables both loss checks (and bit sync from signs).

Bit sync of a C/A channel, 1 ms prompts, edge from a handover on the first
prompt, trials of 100 s (``python3 dv/tb/sync/false_loss.py --parts ca
--cn0 25 --trials 100`` and ``python3 dv/tb/sync/false_loss.py --parts ca
--cn0 30 --trials 20``). The histogram starts empty at the handover, so a
large share of the losses at 25 dB-Hz come in the first 5 s.

.. list-table::
   :header-rows: 1

   * - C/N0 (dB-Hz)
     - Lead
     - Signal
     - Losses in the first 5 s of a trial
     - Losses after 5 s
     - Rate after 5 s
   * - 25
     - 3
     - 10,000 s
     - 117
     - 180
     - 1.9e-2 per s
   * - 25
     - 4
     - 10,000 s
     - 72
     - 107
     - 1.1e-2 per s
   * - 25
     - 6
     - 10,000 s
     - 22
     - 19
     - 2.0e-3 per s
   * - 25
     - 8
     - 10,000 s
     - 5
     - 6
     - 6.3e-4 per s
   * - 25
     - 10
     - 10,000 s
     - 3
     - 0
     - none in 9,500 s
   * - 30
     - 3 and 4
     - 2,000 s each
     - 2 each
     - 0
     - none in 1,900 s each
   * - 30
     - 6, 8 and 10
     - 2,000 s each
     - 0
     - 0
     - none in 1,900 s each

Secondary-code sync of the 4 ms memory code with the 25-chip code, limit
3, random data, trials of 200 s (``python3 dv/tb/sync/false_loss.py
--parts sec --cn0 25 --sec-trials 200`` and ``python3
dv/tb/sync/false_loss.py --parts sec --cn0 30 --sec-trials 50``). A symbol disagrees with probability ``q`` = 0.049 at 25
dB-Hz and 3.6e-7 at 30 dB-Hz (binomial over the 25 prompt signs), and the
computed rate for loss count ``n`` is ``10 q^n (1 - q)`` per second. The
count at loss count 3 lies at about half the computed rate, and neither it
nor the loss at loss count 4 was examined further. In the median at both
levels the first lock of a trial came on prompt 49, counted from the first
prompt that sees the code, and at 25 dB-Hz at most 50 prompts later, after
rounds that noise left without a hit or with two. Of the 18,762 locks at
loss count 1 and 25 dB-Hz (the first of each trial and one after each
loss), one was four indices off the signal's. No other lock of the trials
was at a wrong index.

.. list-table::
   :header-rows: 1

   * - Loss count
     - Losses at 25 dB-Hz in 40,000 s
     - Computed at 25 dB-Hz (per s)
     - Losses at 30 dB-Hz in 10,000 s
     - Computed at 30 dB-Hz (per s)
   * - 1
     - 18,570
     - 4.6e-1
     - 0
     - 3.6e-6
   * - 2
     - 842
     - 2.2e-2
     - 0
     - 1.3e-12
   * - 3
     - 23
     - 1.1e-3
     - 0
     - 4.8e-19
   * - 4
     - 1
     - 5.1e-5
     - 0
     - 1.8e-25
   * - 5
     - 0
     - 2.5e-6
     - 0
     - 6.4e-32
   * - 6
     - 0
     - 1.2e-7
     - 0
     - 2.3e-38
   * - 7
     - 0
     - 5.7e-9
     - 0
     - 8.5e-45

True losses, lead 6 for C/A, limit 3 for the secondary code, 500 trials
each, counted from the first prompt after the change over the trials that
were in sync at the change (``python3 dv/tb/sync/false_loss.py --parts none
--delays 500``). A moved edge goes to a random other position. The
``lowcn0`` group fails when the unit takes longer than the largest delay
rounded up (bound).

.. list-table::
   :header-rows: 1

   * - Change
     - C/N0 (dB-Hz)
     - Trials in sync
     - Median delay
     - Largest delay
     - Bound in ``lowcn0``
   * - C/A edge moved
     - 60
     - 500
     - 2,204 ms
     - 3,380 ms (69 data transitions at the new edge)
     -
   * - C/A edge moved
     - 30
     - 500
     - 1,812 ms
     - 3,183 ms (73 transitions)
     - 3,500 ms
   * - C/A edge moved
     - 25
     - 476
     - 1,867 ms
     - 7,600 ms (184 transitions)
     -
   * - C/A signal removed
     - 30
     - 500
     - 3,811 ms
     - 10,555 ms
     - 11,000 ms
   * - C/A signal removed
     - 25
     - 475
     - 2,471 ms
     - 8,869 ms
     -
   * - Secondary signal removed, loss count 1
     - 25
     - 481
     - 68 ms
     - 148 ms
     - 200 ms
   * - Secondary signal removed, loss count 2
     - 25
     - 497
     - 168 ms
     - 248 ms
     - 300 ms
   * - Secondary signal removed, loss count 3
     - 25
     - 500
     - 268 ms
     - 348 ms
     -
   * - Secondary signal removed, loss count 4
     - 25
     - 500
     - 368 ms
     - 448 ms
     -
   * - Secondary signal removed, loss count 5
     - 25
     - 500
     - 468 ms
     - 548 ms
     -
   * - Secondary signal removed, loss count 6
     - 25
     - 500
     - 568 ms
     - 648 ms
     -
   * - Secondary signal removed, loss count 7
     - 25
     - 500
     - 668 ms
     - 1,136 ms
     - 1,200 ms

In ``sync:lowcn0_long`` the unit gave exactly the model's losses on its
channels without a signal change.

.. list-table::
   :header-rows: 1

   * - Channel
     - ``cfg_sync``
     - Signal
     - Losses
   * - C/A, 25 dB-Hz, from signs and from a handover edge
     - lead 6
     - 400 s
     - 0
   * - C/A, 30 dB-Hz, from signs and from a handover edge
     - lead 6
     - 400 s
     - 0
   * - C/A, 25 dB-Hz, from signs
     - lead 4
     - 200 s
     - 2
   * - C/A, 30 dB-Hz, from a handover edge
     - lead 4
     - 200 s
     - 0
   * - C/A, 25 dB-Hz, from signs and from a handover edge
     - lead 3
     - 400 s
     - 5 and 2
   * - C/A, 30 dB-Hz, from signs
     - lead 3
     - 200 s
     - 0
   * - C/A, 25 dB-Hz, from signs and from a handover edge
     - lead 10
     - 400 s
     - 0
   * - Secondary, 25 dB-Hz
     - loss count 1
     - 200 s
     - 98
   * - Secondary, 25 dB-Hz
     - loss count 2
     - 200 s
     - 6
   * - Secondary, 25 dB-Hz, with and without data
     - loss count 3
     - 400 s
     - 0
   * - Secondary, 25 dB-Hz
     - loss count 7
     - 200 s
     - 0
   * - Secondary, 30 dB-Hz
     - loss counts 1 and 2
     - 400 s
     - 0

Secondary lock on noise-free signs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``python3 dv/tb/sync/false_loss.py --parts lock`` runs the model on
noise-free prompt signs with one data bit per secondary period, for every
start phase of the first prompt that sees the code and every pattern of the
data bits of eight periods. No run locked at a wrong index.

.. list-table::
   :header-rows: 1

   * - Code (chips, mask)
     - Limit
     - Runs
     - First lock
   * - 5, 0x03
     - 0
     - 1,280
     - prompt 9 in every run
   * - 3, 0x1
     - 0
     - 768
     - prompt 5 in every run
   * - 4, 0x7
     - 0
     - 1,024
     - prompt 7 in every run
   * - 2, 0x2
     - 0
     - 512
     - prompt 3 in 256 runs, later ones after rounds with two hits (5 to
       15), none in 4 runs
   * - 4, 0x5
     - 0
     - 1,024
     - prompt 7 in 384 runs, later ones up to prompt 31, none in 140 runs
   * - 5, 0x03
     - 3
     - 1,280
     - none

The codes 0x2 of two chips and 0x5 of four have a shift that equals their
inverse or themselves. They lock only in a round where a data change turns
that shift's window into a miss, so never on constant data. Their locks in
these runs were all at the right index.

Known limits
^^^^^^^^^^^^

- The prompts of a channel before its secondary code arrives (normally
  only the first one) take the bit-sync path and are lost to secondary
  sync.
- A moved bit edge is found only after the count at the new edge passes
  the count at the old edge by the lead. Because the counts are halved at
  63, this takes at most about 69 data transitions (about 138 bits at random
  data) with a lead of 6. Noise at the old edge can make it longer (73
  transitions at 30 dB-Hz and 184 at 25 dB-Hz in the model trials above).
- ``chan_status`` is not used.
