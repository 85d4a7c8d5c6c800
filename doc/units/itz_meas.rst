Measurement epochs and time marks (``itz_meas``)
================================================

``itz_meas`` holds the receiver time base for the measurement side of the
block. It turns each accepted epoch tick into a latch request for the tracking
lanes, collects their reports, and writes one epoch record and one channel
measurement record per channel. It also timestamps rising edges of the
asynchronous ``time_mark`` input. The unit has no RAM. Its record port feeds
the measurement ring of ``itz_host``.

Sample index of a strobe
------------------------

The front end counts accepted samples in ``smp_count``. During the
``smp_valid`` cycle of a sample the count equals that sample's index, and it
moves on in the next cycle, so the count trails the raw ``fe_strobe`` by the
front end's pipeline delay. ``itz_meas`` does not assume that delay. Only
strobes that the front end accepts count, which are the cycles with
``fe_strobe`` and ``fe_enable`` (the front-end enable, ``CTRL[0]``) both high.
A flag is set by every accepted strobe and cleared when ``smp_count`` changes.
While the flag is set, the sample of the last accepted strobe is in flight and
has not been counted yet. The index of the next sample to be strobed is
therefore

``next_index = smp_count + inflight``

where ``inflight`` is the flag, masked off in the cycle in which the count
moves. In a cycle with an accepted strobe, ``next_index`` is the index of that
strobe's sample. This holds for any delay from ``fe_strobe`` to the count
increment shorter than the strobe spacing (12 cycles).

The flag is also cleared in every cycle with ``fe_enable`` low. A disable
discards the samples in the front-end pipeline, and when the count is still
zero it does not move, so a flag left set would make the first sample after
the next enable index 1. The first accepted strobe after an enable is
therefore sample 0, as in the front end.

Epochs
------

An epoch tick in cycle ``t`` names ``S_e``, the index of the first sample
strobed in cycle ``t`` or later, which is ``next_index`` in cycle ``t``. A tick
in the same cycle as a strobe latches that strobe's sample. The unit then works
through these steps:

1. In cycle ``t`` it copies PLL lock, code lock and C/N0 of all 48 channels
   from ``chan_status`` into a register of 480 bits. In cycle ``t + 1`` it
   pulses ``epoch_post_valid`` with ``S_e`` and ``status[0]`` goes high.
2. It waits for ``epoch_mask_valid`` and for one ``latch_valid`` report per
   channel of the mask. Reports may come in any order and may arrive in the
   same cycle as the mask. A report with ``latch_ok`` low marks the channel
   invalid.
3. The epoch record appears on ``rec_valid`` two cycles after the last
   report at the earliest.
4. For every channel of the mask, in increasing channel order, it reads the
   latch RAM (``latch_rd_en``), captures the data, the held status and the
   slip flag in the next cycle, and loads the channel record into the output
   register in the cycle after that. A channel record therefore takes at
   least three cycles.
5. The epoch closes when its last record is taken on ``rec_ready``.
   ``epoch_done`` pulses in the next cycle and ``epoch_count`` increments.

A mask with no channels gives the epoch record alone. The epoch number in the
records is ``epoch_count`` before the increment, so the first epoch after reset
is number 0. Data words of an invalid channel are zero, because the latch RAM
may hold an older epoch's data.

.. list-table:: Channel record fields taken from ``chan_status``
   :header-rows: 1

   * - Record field
     - Source
   * - PLL lock, code lock, C/N0
     - ``chan_status`` bits 3, 4 and [15:8] in the cycle of the tick
   * - cycle slip
     - OR of bit 5 over every cycle since the channel's previous record

The held copy is written only by an accepted tick, so a dropped tick leaves
it unchanged. It is not reset, because every epoch writes it before any of
its records is built. Because a lane starts a sample block only when the
block is complete, the copy never holds the loop's answer to a dump that
ends in the block of ``S_e`` or later.

The mode is not taken from ``chan_status``, because the loop engine reports a
new mode as soon as it sends the update, up to one integration before the
lane applies it. The lane writes its mode at ``S_e`` into bits [52:51] of the
latch word, and the record carries those bits (zero for a channel that did
not latch).

The slip accumulator of a channel is cleared when its record is built and
whenever ``chan_status`` bit 2 (active) is low. Bit 5 is a level that stays
high until the next loop update, so a slip that is still flagged when a record
is built is reported again in the next epoch.

Reads before the first write
----------------------------

The latch RAM sits in ``itz_trk`` and is not reset. It is written only by a
latch with ``latch_ok`` high, but step 4 reads it for every channel of the
mask.

.. list-table::
   :header-rows: 1

   * - Instance (below ``itz_gnss``)
     - Read
     - Why it is harmless
   * - ``u_trk.u_latch_ram``
     - Latch data of a channel whose report had ``latch_ok`` low
     - The channel is invalid in this epoch, and its data words are replaced
       by zero. The valid flags are reset and cleared when an epoch opens.

Dropped ticks and the enable
----------------------------

A tick that arrives while an epoch is open (from the tick until its last record
is taken) is dropped. ``tick_dropped`` pulses in the next cycle and
``status[1]`` is set. The flag is written into bit 8 of the next epoch record
that is loaded into the output register, and it is cleared at that moment. A
tick dropped in the cycle in which that record is loaded goes into its bit 8
directly, so ``status[1]`` stays low. A tick dropped after the epoch record of
the open epoch has been loaded therefore appears in the following epoch's
record.

Note that ``MEAS_STATUS[1]`` is specified as cleared by writing ``IRQ_RAW``
bit 2. That write is not visible to ``itz_meas``, so the bit stays set until
the next epoch record carries it. The interrupt bit itself is cleared by the
write as usual.

While ``cfg_enable`` is low, ticks are ignored and not counted as dropped. An
epoch that is already open when ``cfg_enable`` falls runs to completion.

Time marks
----------

``time_mark`` passes through ``itz_sync2``. Let ``E`` be a cycle at the end
of which ``time_mark`` is sampled high after it was sampled low at the end of
cycle ``E - 1``. The synchronized rise is seen in cycle ``E + 2``. The
timestamp is the index of the last sample strobed in cycle ``E`` or earlier
and the number of cycles ``E - s`` from that strobe's cycle ``s``. Because strobes are at least 12 cycles apart, at most one strobe falls
in cycles ``E + 1`` and ``E + 2``. The unit keeps the index and age of the last
two accepted strobes and picks the older one when the newer strobe is less
than two cycles old. The offset saturates at 0xFFFF. Before the first accepted
strobe after reset the record holds index 0 and offset 0xFFFF. Apart from
that case, you must not rely on the index and offset of a mark taken while
the front end is disabled or before its first accepted sample, which the
interface leaves free.

The synchronizer flops hold reset values in the first two cycles with
``rst_n`` high (``R`` and ``R + 1``). The edge detector therefore waits until
cycle ``R + 2`` and then needs one low synchronized sample before it accepts
a rise, which makes ``E = R + 1`` the earliest edge counted after reset. A
mark that is high through the end of reset or rises in cycle ``R`` looks
the same after the synchronizer and is ignored. After a counted edge a
three-bit counter holds the detector off for four cycles, so a second edge
with ``E2 - E1`` of 2 or 3 is ignored. An ignored edge is not queued, does
not advance the mark number and does not set ``status[2]``. The hold-off
gives a fixed rule for pulses that the synchronizer might or might not
separate, and it limits the queue input to one mark every four cycles.

A detected edge enters a four-entry queue one cycle later. Time-mark records
have priority over epoch records at every record boundary, so a mark record can
appear between the records of one epoch. Each record carries the mark number
(0 for the first mark after reset). ``mark_done`` pulses in the cycle after the
record is taken. If the queue is full, the mark is lost and ``status[2]`` is
set until the next mark is detected, whose record then has bit 8 set. The queue only fills when the record
port is held off for four marks in a row.

Ports and status
----------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``status[0]``
     - an epoch is open
   * - ``status[1]``
     - a tick was dropped since the last epoch record
   * - ``status[2]``
     - a time mark was lost and no mark has been detected since
   * - ``status[7:3]``
     - zero
   * - ``epoch_count``
     - epochs completed since reset

Verification
------------

The testbench (``dv/tb/meas``) drives a front-end model with random strobe
spacing of 12 to 40 cycles and a count delay of 4 cycles, then 1 cycle. A lane
model answers each post with a random channel set, latch reports in random
order with about one in ten marked not ok, and random latch data. The record
port sees random backpressure, with stretches at 10 percent ready. Expected
``S_e`` values and timestamps come from the testbench's own strobe schedule,
and expected records from its channel-status model. The bound checker
``dv/sva/itz_meas_sva.sv`` is attached in every run.

.. list-table::
   :header-rows: 1

   * - Case
     - Result (``make unit U=meas``, seed 11)
   * - 60 epochs over changing channel sets, including empty and full masks,
       with the channel status changed after about one latch report in three
       and, in half the epochs, between the tick and the mask. Lock and C/N0
       are expected as they were at the tick
     - pass, 1,057 records compared, 223 status changes between reports and
       33 before the first report. The old design, which read them when the
       record was built, fails at the first moved status (cycle 342)
   * - ticks in a strobe cycle and in the cycle after a strobe
     - pass, 23 and 32 cases
   * - dropped ticks before the latches and after the epoch record
     - pass, 30 dropped ticks
   * - tick with ``cfg_enable`` low
     - pass
   * - time marks at random cycles, in a strobe cycle, one and two cycles
       before a strobe, one cycle after a strobe, and before any strobe
     - pass, 241 marks
   * - two marks 2, 3, 4, 5 and 6 cycles apart, with strobes stopped
     - pass, the second mark recorded from 4 cycles on
   * - port held with a mark record in the output register until the
       record of a one-channel epoch and a second mark wait (3 trials, the
       epoch record waiting 15 to 17 cycles and the mark 12)
     - pass, the two mark records leave before the epoch record and its
       channel record
   * - mark held high through reset, mark rising in cycle ``R``, mark
       rising in cycle ``R + 1``, each followed by the first counted mark
       (number 0, index 0, offset 0xFFFF)
     - pass

Seeds 1 to 8 also pass (``build/meas/obj/Vtb_itz_meas +seed=N``). Six faults
were planted one at a time in copies of the RTL under ``build/meas/mut`` and
each was caught: synchronizer delay of 1, no in-flight correction, no slip
accumulation, dropped-tick flag never cleared, no tick dropping, and the
newer strobe always used for marks.

``dv/formal/meas/meas.sby`` proves six properties by k-induction at depth 8,
which makes the proof unbounded: a post only follows an accepted tick and
never falls inside an open epoch, ``S_e`` stays fixed while the epoch is
open, a record holds until it is taken, ``epoch_count`` moves only with
``epoch_done``, and the latch RAM is read only inside an epoch. Its cover
task reaches two whole epochs with a channel record each (step 17). The
concurrent twins of these properties are in ``dv/sva/itz_meas_sva.sv``.

The mark before any strobe rises one cycle after reset, because a rise in
cycle ``R`` is ignored. The close-mark and reset cases fail on the design
without the hold-off and the reset rule (an unexpected record each).

The test does not cover offset saturation after 65,535 cycles without a
strobe, a full time-mark queue, or a reset in the middle of an epoch.

The testbench holds ``fe_enable`` high. Strobes that a disabled front end
ignores, followed by an enable, and a disable that discards sample 0 are
tested at the top level (``top:obs_mark_enable``), and a tick dropped in the
cycle in which its epoch record is loaded by ``top:obs_drop_load``.
