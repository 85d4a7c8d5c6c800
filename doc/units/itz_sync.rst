Symbol sync (itz_sync)
======================

``itz_sync`` turns the prompt sums of channels in track or hold mode into
soft navigation symbols and writes them as navigation records. A prompt
enters an 8-entry event FIFO and one sequencer handles it in 6 cycles: it
reads the channel's sync state (one ``itz_ram_1rw`` word of 677 bits),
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

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [5:0]
     - Bit-sync lead: the histogram leader must exceed the runner-up by this
       many counts. 0 disables bit sync from signs.
   * - [6]
     - Count sign changes only on prompts with ``prompt_locked`` high.
   * - [11:8]
     - Soft symbol shift ``h``.
   * - [17:12]
     - Not used. Each channel's slot arrives with its prompts
       (``prompt_slot``).
   * - [18]
     - Secondary-code sync enable.
   * - [25:19]
     - Largest number of sign mismatches for a secondary-code match.
   * - [28:26]
     - Secondary-code loss count: lock is dropped after this many
       consecutive symbols that do not match. 0 disables the check.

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
and marks the channel's records as fine-acquisition edges. Integration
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
so old evidence fades and a moved edge is found within a bounded time. Bit
sync is lost when the leader is at another position than the declared edge
and exceeds the count at the edge by at least the configured lead. This
applies to edges from a handover as well, and a lead of 0 disables the
check. On a loss the partial bit sum is dropped, and the ordinary decision
above declares the new edge as soon as the leader exceeds the runner-up by
the lead, normally on the next prompt. Symbol numbers go on from the last
symbol before the loss.

Secondary-code synchronization
------------------------------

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
code. For a code of ``S`` chips (mask bit 1 means -1) each
channel keeps the last ``S`` prompt signs ``H`` (newest in bit ``S - 1``)
and a hypothesis ``c`` for the secondary index of the newest prompt, with
the reference ``R[j] = mask[(c + 1 + j) mod S]``. Each prompt advances ``c``
by one. Once ``S`` prompts are seen, the prompt is a match when the number
of bits where ``H`` and ``R`` differ is at most the mismatch limit, or at
least ``S`` minus it (inverted data). A match locks the index. Without a
match the hypothesis moves one index further, so every index is tried
within ``S`` prompts. After lock each prompt I is multiplied by its chip
(-1 for mask bit 1) before it is summed, and a symbol ends with the prompt
of index ``S - 1``.

After lock the history and the reference are compared again at the end of
every symbol, where ``H`` holds exactly the prompts of that symbol. A symbol
disagrees when its mismatch count lies above the limit and below ``S``
minus the limit. The lock is lost after ``n`` consecutive disagreeing
symbols, where ``n`` is the loss count of ``cfg_sync`` (1 to 7), and the
hypothesis search then continues from the current index with the history it
has, so a new lock can come within ``S`` prompts. The symbol that completes
the count is still delivered.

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
of ``dv/sva/itz_sync_sva.sv``. The testbench draws random data bits and
noise (one third of the signal amplitude per period), computes every
expected soft symbol from its own sums, and checks each record's symbols,
edge flag, order and numbering.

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
     - 26 symbols, none missing
   * - two channels interleaved, one on slot 12 (25 chips), one on slot 21
       (NH20 code, 20 chips), 700 prompts each
     - 26 and 32 symbols, none missing, each slot read through client 9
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
   * - reset in the middle of traffic, a prompt in the first cycle after it
     - outputs idle in reset, 24 symbols on a new channel, none missing

Apart from the two secondary-coded channels, the tests run one channel at a
time. The last run gave 40 symbols on the moved edge and 24 after the
secondary slip. Noise that flips prompt signs between edges, a false loss at
low signal level, data bits on a secondary-coded channel and a slot change
during a track run are not tested.

Known limits
^^^^^^^^^^^^

- The prompts of a channel before its secondary code arrives (normally
  only the first one) take the bit-sync path and are lost to secondary
  sync.
- A moved bit edge is found only after the count at the new edge passes
  the count at the old edge by the lead. Because the counts are halved at
  63, this takes at most about 69 data transitions (about 138 bits at random
  data) with a lead of 6.
- ``chan_status`` is not used.
