Itzehoe-GNSS interface specification
====================================

Itzehoe-GNSS is a 48-channel GPS L1 C/A and BOC(1,1) acquisition and
tracking baseband. It runs on one core clock ``clk`` (425 MHz) with one
synchronous active-low reset ``rst_n``. Samples arrive from the front end
with a strobe that is synchronous to ``clk``. Software programs the block
through an APB4 port, and the block writes measurement, navigation and
acquisition records into three circular buffers in system memory through an
AXI4 write-only master.

This document states what is seen at the ports and in the registers, and the
arithmetic that the bit-accurate model reproduces. The unit documents beside
it (``doc/units``) carry the microarchitecture.

Builds
------

The top module ``itz_gnss`` has two parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``HIGH_DYNAMIC``
     - 1
     - 1 builds the Doppler-rate transform of fine acquisition and the
       rate-of-rate (jerk) term of the carrier and code NCOs. 0 builds the
       terrestrial variant: the fine-acquisition rate is zero and the jerk
       terms are absent (written values are ignored and read back as zero).
   * - ``AXI_ADDR_W``
     - 40
     - Width of ``m_axi_awaddr``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 425 MHz.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``fe_strobe``
     - in
     - 1
     - One sample per cycle in which it is high. Strobes are at least 12
       cycles apart (32.736 Msps at most).
   * - ``fe_i``, ``fe_q``
     - in
     - 4 each
     - Sample, two's complement, in the low ``b`` bits (``b`` = 2, 3 or 4,
       register ``FE_CFG``). Unused high bits are ignored.
   * - ``s_apb_*``
     - in/out
     - 
     - APB4 slave: ``psel``, ``penable``, ``pwrite``, ``paddr[15:0]``,
       ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]``, ``prdata[31:0]``,
       ``pready``, ``pslverr``.
   * - ``epoch_tick``
     - in
     - 1
     - Synchronous one-cycle pulse that requests a measurement epoch.
   * - ``time_mark``
     - in
     - 1
     - Asynchronous; a rising edge is timestamped.
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - out/in
     - 
     - AXI4 write master, 64-bit data, ``awid`` and ``bid`` 4 bits (always 0).
       No read channels.
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_RAW & IRQ_ENABLE)`` one cycle later.
   * - ``agc_valid``, ``agc_i_hist``, ``agc_q_hist``
     - out
     - 1, 64, 64
     - AGC magnitude histograms of the raw input. ``agc_valid`` is high for
       one cycle when a window ends. Both histograms are valid in that cycle
       and hold their value until the next window ends (section AGC
       statistics).

Reset
-----

``rst_n`` is sampled at the rising edge of ``clk``, and one rising edge
with ``rst_n`` low resets the block. The minimum reset is therefore one clock
cycle. Hold ``rst_n`` low for at least one period of ``clk``, with the setup
and hold times of the reset input met at that edge. A longer reset has the
same effect. Every control register takes its reset value at that edge. The
block has no reset synchronizer, no registered reset and no RAM clear after
reset, so no port holds off after reset ends.

RAM contents are not reset and no behaviour depends on them after reset. A
read of an entry that was not written since reset never reaches a register, a
decision or a record, and the unit documents list such reads. The block has
one reset, so there is no reset of a single domain. The APB master, the
interconnect and the memory are expected to be reset with the block, and
transfers in progress when reset is asserted are abandoned.

Every output is driven from a flip-flop or a constant, so in the cycle in
which ``rst_n`` first goes low the outputs still show the state before
reset. From the first rising edge with ``rst_n`` low up to and including the
first cycle after reset, the ports behave as follows.

.. list-table::
   :header-rows: 1

   * - Port
     - During reset and in the first cycle after it
     - First transfer after reset
   * - ``s_apb_*``
     - ``pready`` and ``pslverr`` low, so no transfer completes.
     - A transfer whose setup phase is in the first cycle after reset is
       accepted and completes like any other access, with one wait state for
       a register read.
   * - ``m_axi_*``
     - ``awvalid`` and ``wvalid`` low. ``bready`` is always high.
     - Every ring is disabled by reset, so the first request follows the
       first record after software enables a ring (``RING_CTRL``).
   * - ``fe_strobe``, ``epoch_tick``
     - Ignored at every edge with ``rst_n`` low.
     - Sampled from the first cycle after reset. Reset clears ``CTRL``, so a
       strobe counts once the front end is enabled and a tick once
       measurement epochs are enabled.
   * - ``time_mark``
     - Ignored.
     - The first edge counted is at least one cycle after the first cycle
       with ``rst_n`` high (section Time mark record).
   * - ``irq``
     - Low.
     - Low until an enabled source is raised after reset.
   * - ``agc_valid``, ``agc_i_hist``, ``agc_q_hist``
     - Low and zero.
     - Zero until the first window after reset ends (section AGC
       statistics).

APB behaviour
-------------

Every access takes at least one wait state. Reads of registers return in the
second cycle of the access phase. Accesses that are forwarded to a unit (code
loading, channel commands) wait for that unit and finish in at most 16 cycles,
because ``itz_code`` acknowledges a code write within 13 cycles and a channel
command finishes once it is queued for the loop engine. The exception is a
channel command written while a start command of another channel still waits
for the loop engine to become idle. That command waits as long as one loop
engine job.
``pslverr`` is asserted on:

- an address that is not in the map below, read or write,
- a write to a read-only register,
- a refused write (named in the register tables below).

A write with ``pslverr`` changes nothing. ``pstrb`` selects the bytes written.
A write takes effect at the end of its first access cycle unless stated
otherwise, and a write to a ring register one cycle later. A read returns the
register as it was in the first access cycle (``CH_COMMIT_AT`` as it was in the
setup cycle), so a count or flag that changes at the end of that cycle shows
at the next read.
A write with a partial strobe to a register that starts a command (for
example ``SRCH_CTRL``) starts the command only if the byte holding the command
bit is written. ``pprot`` is ignored.

Register map
------------

All registers are 32 bits at word addresses. Reset values are zero unless
stated. RW registers read back what was written to their fields, and bits
outside the fields read as zero. W1C bits clear when written
with one. ``go`` bits read as zero.

Global registers
^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x495A4731.
   * - 0x004
     - ``BUILD``
     - RO
     - [0] ``HIGH_DYNAMIC``, [15:8] channels (48), [23:16] lanes (8).
   * - 0x008
     - ``CTRL``
     - RW
     - [0] front end enable, [1] fine acquisition enable, [2] measurement
       epochs enable.
   * - 0x00C
     - ``VERSION``
     - RO
     - [7:0] minor version (0), [15:8] major version (1).
   * - 0x010
     - ``IRQ_RAW``
     - W1C
     - [17:0] sticky event bits, one per source (table below). When a
       write of one meets a new event of the same source in the cycle that
       the bit is written, the event wins and the bit stays set.
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - Enable per source.
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - ``IRQ_RAW & IRQ_ENABLE``. Writing one clears the raw bit, whatever
       the enable, and an event of the same source in that cycle wins as for
       ``IRQ_RAW``.
   * - 0x020
     - ``FE_CFG``
     - RW
     - [1:0] input bits (0: 2, 1: 3, 2: 4; 3 behaves as 4), [7:4]
       requantization shift.
   * - 0x024
     - ``FE_IF_FREQ``
     - RW
     - IF NCO increment per sample (two's complement, 2^-32 cycle).
   * - 0x028
     - ``SAMPLE_LO``
     - RO
     - Sample count [31:0] (number of samples accepted since the front end
       was enabled). Reading ``SAMPLE_LO`` captures [47:32] for
       ``SAMPLE_HI``.
   * - 0x02C
     - ``SAMPLE_HI``
     - RO
     - [15:0] captured sample count [47:32].
   * - 0x030
     - ``RS_CFG``
     - RW
     - [3:0] resampler requantization shift.
   * - 0x034
     - ``RS_SB_FREQ``
     - RW
     - Sideband NCO increment per input sample (two's complement, 2^-32
       cycle). Zero disables the shift.
   * - 0x038
     - ``RS_RATE``
     - RW
     - Rate NCO increment per input sample (2^-32 of an output period). It
       must be at least 0x00D9BA43, because the accumulator holds at most 301
       full-scale input samples per output period.
   * - 0x040
     - ``SNAP_CTRL``
     - W
     - [13:0] length in 8-sample words (0 means 8,192, values above 8,192
       capture 8,192), [31] go. A go while a capture or a search runs is
       refused without ``pslverr`` (interrupt source 4) and changes nothing
       else.
   * - 0x044
     - ``SNAP_STATUS``
     - RO
     - [0] capture busy, [1] snapshot valid (cleared when the next capture
       starts).
   * - 0x048
     - ``SNAP_TAG_EPOCH``
     - RO
     - Epoch count at the first snapshot sample.
   * - 0x04C, 0x050
     - ``SNAP_TAG_SAMPLE_LO/HI``
     - RO
     - Input sample index of the first input sample of the first snapshot
       sample.
   * - 0x054
     - ``SNAP_TAG_PHASE``
     - RO
     - Rate NCO phase before that input sample was added.
   * - 0x060
     - ``SRCH_CFG``
     - RW
     - [5:0] code slot, [9:6] log2 N (6 to 14), [15:10] noncoherent blocks
       K (1 to 63), [17:16] sideband mode (0 none, 1 upper, 2 lower, 3
       both), [20:18] mask count (1 to 4), [27:24] dedup window (cells).
   * - 0x064
     - ``SRCH_DOP_START``
     - RW
     - First Doppler hypothesis, two's complement, 2^-16 FFT bin.
   * - 0x068
     - ``SRCH_DOP_STEP``
     - RW
     - Hypothesis step, 2^-16 FFT bin.
   * - 0x06C
     - ``SRCH_DOP_COUNT``
     - RW
     - [7:0] number of hypotheses (1 to 128).
   * - 0x070
     - ``SRCH_THRESHOLD``
     - RW
     - [15:0] threshold on peak over plane mean, unsigned 8.8.
   * - 0x074
     - ``SRCH_CODE_INC``
     - RW
     - Code NCO increment per resampled sample, 2^-32 chip.
   * - 0x078
     - ``SRCH_SB_ROT``
     - RW
     - [13:0] sideband offset in bins for sideband modes 1 to 3.
   * - 0x07C, 0x080
     - ``SRCH_FINE_START_LO/HI``
     - RW
     - Fine start sample (input sample index) for the candidates of the next
       search, ``LO`` [31:0] and ``HI`` [15:0].
   * - 0x084 to 0x090
     - ``SRCH_MASK0`` to ``SRCH_MASK3``
     - RW
     - [13:0] first bin, [29:16] last bin of the piece (inclusive).
   * - 0x094
     - ``SRCH_CTRL``
     - W
     - [0] go, [1] abort. A go is refused while a search or a capture runs,
       when a field is out of range (log2 N outside 6 to 14, K of 0, a
       hypothesis count of 0 or above 128, a mask count of 0 or above 4, or
       K times N above 65,536 samples), when no valid snapshot exists
       (``SNAP_STATUS[1]`` low), and when K times N exceeds the samples of the
       last capture (the words it captured under the length rule of
       ``SNAP_CTRL``, times 8). A search
       therefore reads only words that the last capture wrote. A refused go
       sets ``SRCH_STATUS[3]``, ends without ``pslverr`` and changes nothing
       else. The snapshot stays valid after a search, so several searches can
       run on one capture. The search takes every ``SRCH_*``
       value when its go is accepted, so later writes apply to the next
       search. An abort acts only on a running search, so an abort written
       together with a go that starts a search is ignored. An abort that
       meets a search while it queues its candidates keeps those already
       queued, which ``SRCH_STATUS[15:8]`` counts. When an abort meets the
       end of a search, ``SRCH_STATUS[2]`` shows whether it took effect.
   * - 0x098
     - ``SRCH_STATUS``
     - RO
     - [0] busy, [1] done (sticky until the next accepted search), [2]
       aborted (the last search was aborted), [3] refused (the last go was
       refused), [15:8] candidates queued by the last search, [31:16] search
       id (the first search after reset has id 1).
   * - 0x09C
     - ``SRCH_CYCLES``
     - RO
     - Core cycles from the cycle the search starts to the cycle the last
       candidate enters the queue, or to the cycle before done when there is
       none.
   * - 0x0A0
     - ``SRCH_DOP_START_HZ``
     - RW
     - First hypothesis in 2^-8 Hz, two's complement.
   * - 0x0A4
     - ``SRCH_DOP_STEP_HZ``
     - RW
     - Step in 2^-8 Hz.
   * - 0x0B0
     - ``FA_CFG``
     - RW
     - [9:0] T in ms (20 to 500), [14:10] N_B (1 to 20), [21:15] N_B0
       (rate bins, up to 64), [25:22] log2 N_f (up to 10). A 4,092-chip
       code dumps every 1,023 chips in fine mode and uses T as given, with
       N_B = 4 and the symbol edge taken from its code phase, so the N_B
       field does not apply to it. Fine acquisition reads this register,
       ``FA_RATE_THR``, ``FA_RES_THR``, ``HZ_TO_NCO`` and
       ``NOM_CODE_FREQ`` while it works on a candidate, so change them only
       while no candidate is queued or held.
   * - 0x0B4
     - ``FA_RATE_THR``
     - RW
     - [15:0] rate threshold, unsigned 8.8, over the noise estimate.
   * - 0x0B8
     - ``FA_RES_THR``
     - RW
     - [15:0] residual threshold, unsigned 8.8, over the noise estimate.
   * - 0x0BC, 0x0C0
     - ``HZ_TO_NCO_LO/HI``
     - RW
     - 64-bit factor from 2^-8 Hz to carrier frequency units (2^-64 cycle
       per sample), 2^-16 fixed point, which is 2^72/fs for a sample rate
       fs. ``HI`` holds bits [63:32].
   * - 0x0C4, 0x0C8
     - ``NOM_CODE_FREQ_LO/HI``
     - RW
     - Nominal code rate, 2^-64 chip per input sample.
   * - 0x0D0
     - ``MEAS_STATUS``
     - RO
     - [0] epoch open, [1] tick dropped (sticky, cleared when the next
       epoch record is written), [2] time mark lost (a mark found the
       four-entry queue full, cleared by the next time mark record).
   * - 0x0D4
     - ``EPOCH_COUNT``
     - RO
     - Epochs completed.
   * - 0x0D8
     - ``OVERRUN_COUNT``
     - RO
     - [15:0] channel overruns since reset (saturates at 0xFFFF).
   * - 0x0E0
     - ``LANE_BUSY``
     - RO
     - Free-running sum over the lanes of busy cycles.
   * - 0x0E4, 0x0E8
     - ``OVERRUN_LO/HI``
     - W1C
     - Per-channel overrun flags ([15:0] of ``HI`` for channels 32 to 47).
       A write of one that meets a new overrun of the channel leaves the
       flag set.
   * - 0x0F0
     - ``SYNC_CFG``
     - RW
     - [5:0] bit-sync lead (0 disables bit sync from signs), [6] count sign
       changes only on prompts with PLL lock, [11:8] soft symbol shift,
       [18] secondary-code sync enable, [25:19] secondary-code mismatch
       limit, [28:26] secondary-code loss count (0 disables the check). The
       ``itz_sync`` unit document gives the rules.
   * - 0x0F8
     - ``FE_ERROR_COUNT``
     - RO
     - [15:0] front-end strobe errors since reset (saturates at 0xFFFF).

Loop coefficient sets
^^^^^^^^^^^^^^^^^^^^^

Four sets of eight registers at ``0x100 + 0x20*set + 4*k``. Each channel
selects one set. The meaning of each register is given in the ``itz_loop``
unit document. A fine start selects set 0, and a handover then moves the
channel to the set named by [31:30] of register 4 (C/A slot) or register 5
(BOC(1,1) slot) of set 0. Bits [31:30] of register 3 give the log2 of the
code period in ms for the C/N0 estimate (2 for a 4 ms BOC(1,1) code). These
fields are 0 after reset, so every handover stays on set 0 unless you
write them. The whole 1,024-bit block is presented to the loop engine as
``cfg_loop_coef`` with set ``s``, register ``k`` at bits
``[(8*s+k)*32 +: 32]``.

The loop engine reads a set during every update of a channel that uses it,
so an update that meets a write to the set can use old and new values
together. To change the coefficients of running channels, write a
set that no channel uses and move the channels to it with a commit of the
loop set field. Set 0 and the sets that it names for a handover must not
change while fine acquisition holds a candidate.

Record rings
^^^^^^^^^^^^

Three rings at ``0x180 + 0x20*r`` (r = 0 measurement, 1 navigation,
2 acquisition).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - +0x00, +0x04
     - ``RING_BASE_LO/HI``
     - RW
     - Base byte address, 32-byte aligned: ``LO`` [31:5], with [4:0]
       reading as zero, and ``HI`` [AXI_ADDR_W-33:0].
   * - +0x08
     - ``RING_SIZE``
     - RW
     - [4:0] log2 of the number of 32-byte records (0 to 16).
   * - +0x0C
     - ``RING_WR``
     - RO
     - [16:0] write index (records, modulo 2 x size).
   * - +0x10
     - ``RING_RD``
     - RW
     - [16:0] read index, written by software.
   * - +0x14
     - ``RING_CTRL``
     - RW/W
     - [0] enable, [1] restart (write one, reads zero).
   * - +0x18
     - ``RING_STATUS``
     - RO
     - [0] halted on an error response, [1] full, [31:16] records dropped
       (saturating, restarted by a disable, see ``Rings and DMA``).

Code loading
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x200
     - ``CODE_SLOT``
     - RW
     - [5:0] slot (64 slots, 0 to 63). A write also resets the word
       pointer to zero.
   * - 0x204
     - ``CODE_DATA``
     - W
     - 32 chips, bit ``k`` is chip ``32*p + k`` (1 means chip value -1),
       where ``p`` is the word pointer, which then increments. Refused while
       the slot is in use.
   * - 0x208
     - ``CODE_LEN``
     - RW
     - [12:0] code length in chips (128 to 4,092, other values are
       refused), [16] sine-BOC(1,1) subcarrier. Refused while the slot is in
       use.
   * - 0x20C
     - ``CODE_GEN``
     - W
     - [9:0] G2 initial state (bit k holds G2 stage k+1; PRN 1 is 0x0DF),
       [31] go. Fills the slot with 1,023 C/A
       chips and sets the length to 1,023, which ``CODE_LEN`` then reads.
       The subcarrier flag is not changed. Refused while the slot is in use.
   * - 0x210
     - ``CODE_SEC_LEN``
     - RW
     - [6:0] secondary code length (0 or 1 means none, up to 100).
       Refused while the slot is in use.
   * - 0x214 to 0x220
     - ``CODE_SEC0`` to ``CODE_SEC3``
     - RW
     - Secondary code chips 0 to 99 (``SEC3`` [3:0] holds chips 96 to 99).
       Refused while the slot is in use.
   * - 0x224
     - ``CODE_STATUS``
     - RO
     - [0] generator busy.

A slot is in use while an active channel names it or a search runs on it.
Refused writes end with ``pslverr``. A code-loading write while
``CODE_STATUS[0]`` is set waits until the generator finishes (at most 1,030
cycles), which is an exception to the 16-cycle bound on APB accesses, as is
a channel command queued behind a waiting start (``APB behaviour``).

The in-use check is made when a write is accepted. A channel that becomes
active on the slot later (a start still pending, or a fine start) does not
stop a write already accepted, nor the generator, which fills the slot while
``CODE_STATUS[0]`` is set. Load a slot completely before you start a channel
or a search on it, and do not load a slot while candidates of a search on it
are queued or in fine acquisition.

AGC statistics
^^^^^^^^^^^^^^

The front end counts the magnitude levels of the raw input samples on each
rail, before the IF wipe-off and the requantization, over windows of
``2^W`` accepted samples. A sample with ``b`` input bits has the value
``x = sext(fe_x[b-1:0])`` and the magnitude level ``x`` for ``x >= 0`` and
``-x - 1`` for ``x < 0``, so the levels are 0 to ``2^(b-1) - 1`` (two
levels at 2 bits, four at 3 bits, eight at 4 bits). Every accepted sample
counts, including one flagged as a front-end error. Levels that the input
width does not have count zero.

A window starts with the first sample accepted after any of these: the
front end is enabled, ``FE_CFG`` is written with a new input width (codes 2
and 3 are the same width), ``AGC_CFG`` is written, or the block leaves
reset. The counts of an unfinished window are discarded when the front end is
disabled or one of these writes happens. Such a write takes effect in the
cycle after its first access cycle. A sample strobed before that cycle
belongs to the old window and still ends it when it is the window's last
sample. When the ``2^W``-th sample of a window has been
counted, the window's counts are copied to the ``AGC_*_HIST`` registers and
to the ports, ``agc_valid`` pulses, ``AGC_STATUS`` counts the window,
interrupt source 16 is raised, and the next window starts with the next
accepted sample. A count of a whole window fits in 21 bits, so no counter
wraps.

For the last sample of a window strobed in cycle ``t``, the count registers
hold the new counts from cycle ``t + 2``, ``agc_valid`` is high in cycle
``t + 3``, and ``AGC_STATUS`` and ``IRQ_RAW[16]`` change at the end of cycle
``t + 3``.

The ports carry each level as a fraction of the window in 2^-8 units:
``agc_i_hist[8k+7:8k] = min(255, count_k >> (W - 8))`` for I level ``k``
(0 to 7), and the same for ``agc_q_hist``. Both ports are zero after reset
until the first window ends.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x240
     - ``AGC_CFG``
     - RW
     - [4:0] ``W``, log2 of the window length in input samples (8 to 20,
       other values are refused). Reset value 16. A write without byte 0
       keeps ``W`` and restarts the window.
   * - 0x244
     - ``AGC_STATUS``
     - RO
     - [15:0] windows completed since reset (wraps at 2^16).
   * - 0x260 to 0x27C
     - ``AGC_I_HIST0`` to ``AGC_I_HIST7``
     - RO
     - [20:0] I samples at magnitude level ``k`` in the last completed
       window.
   * - 0x280 to 0x29C
     - ``AGC_Q_HIST0`` to ``AGC_Q_HIST7``
     - RO
     - [20:0] Q samples at magnitude level ``k`` in the last completed
       window.

The sixteen count registers change together when a window ends. A set of
reads belongs to one window when ``AGC_STATUS`` reads the same before and
after it.

Overruns
^^^^^^^^

A channel overruns when the sample ring is about to overwrite samples that
the channel has not processed yet. The channel stops as on a stop command
(a pending commit is cancelled), its ``OVERRUN_LO/HI`` bit and
``CH_STATUS[4]`` are set, ``OVERRUN_COUNT`` increments and ``IRQ_RAW[7]`` is
set. The owner state does not change. The measurement ring shows the
stop: the channel's bit is clear in word 3 of every later epoch record until
the channel is started again, and
if an epoch was open and the channel had not latched ``S_e``, its channel
measurement record of that epoch has word 0 bit 16 (valid) clear.

A front-end strobe error (a strobe fewer than 12 cycles after the previous
accepted strobe) sets ``IRQ_RAW[14]`` and increments ``FE_ERROR_COUNT``. The
sample is accepted and processed, nothing stops, and no record shows the
error.

Channel ownership
^^^^^^^^^^^^^^^^^

Each channel has an owner state: free (0), fine (1, claimed by fine
acquisition) or host (2). ``CH_STATUS[1:0]`` reads this code, and 3 is never
read.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0F00, 0x0F04
     - ``OWN_CLAIM_LO/HI``
     - W
     - Bit per channel: free becomes host. Other states are unchanged.
   * - 0x0F08, 0x0F0C
     - ``OWN_RELEASE_LO/HI``
     - W
     - Bit per channel: host or fine becomes free. A fine channel released
       this way ends its candidate with an aborted record, and the channel
       is stopped.
   * - 0x0F10, 0x0F14
     - ``OWN_FREE_LO/HI``
     - RO
     - Channels in the free state.
   * - 0x0F18, 0x0F1C
     - ``OWN_FINE_LO/HI``
     - RO
     - Channels owned by fine acquisition.
   * - 0x0F20, 0x0F24
     - ``OWN_HOST_LO/HI``
     - RO
     - Channels owned by the host.

``OWN_CLAIM`` and ``OWN_RELEASE`` take effect in the first access cycle of the
write. When an ``OWN_CLAIM`` write and a claim by fine acquisition meet on one
channel in one cycle (a claim request in cycle t meets a write whose first
access cycle is t+1), the host write wins and fine acquisition is granted a
different free channel or none. A return from fine acquisition is accepted
only when the tag it carries matches the channel's current owner tag. The
owner tag increments on every owner change, so a return after a host release
is ignored, and so is a return that meets an ``OWN_RELEASE`` of its channel
in one cycle. An ``OWN_CLAIM`` of a channel that fine acquisition returns in
the first access cycle of the write leaves the channel free, because the
channel was not free in that cycle. A channel handed over with a pass record
stays owned by fine acquisition and tracks until you release it, so channel
commands, which need a host channel, never meet a handover.

Channel registers
^^^^^^^^^^^^^^^^^

Channel ``c`` (0 to 47) has sixteen registers at ``0x1000 + 0x40*c``.
Registers +0x04 to +0x34 are shadows. A write sets the shadow and marks its
fields in the channel's pending field mask. A command in ``CH_CTRL`` sends
the shadow fields named by the mask to the loop engine and clears the mask.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (mask bit)
   * - +0x00
     - ``CH_CTRL``
     - W
     - [1:0] command: 1 start, 2 commit, 3 stop.
   * - +0x04
     - ``CH_MODE``
     - RW
     - [1:0] mode (0 idle, 1 fine, 2 track, 3 hold) (0), [7:2] slot (1),
       [12:8] integration length in code periods 1 to 20 (2), [14:13] loop
       coefficient set (9).
   * - +0x08
     - ``CH_SPACING``
     - RW
     - [7:0] early-late spacing, [15:8] very-early-very-late spacing, in
       2^-6 chip (3).
   * - +0x0C, +0x10
     - ``CH_CARR_FREQ_LO/HI``
     - RW
     - Carrier frequency, two's complement, 2^-64 cycle per sample (4).
   * - +0x14
     - ``CH_CARR_RATE``
     - RW
     - Carrier rate, 2^-64 cycle per sample squared (5).
   * - +0x18
     - ``CH_CARR_JERK``
     - RW
     - Carrier rate of rate, 2^-96 cycle per sample cubed (6). Ignored in
       the terrestrial build.
   * - +0x1C
     - ``CH_CODE_FRAC``
     - RW
     - Code phase fraction, 2^-32 chip (7).
   * - +0x20
     - ``CH_CODE_CHIP``
     - RW
     - [11:0] code chip (7), [22:16] secondary code index (10). The
       secondary index counts code periods for the measurement record and
       does not enter the correlation, because the correlator does not
       remove the secondary code (``SYNC_CFG[18]`` does).
   * - +0x24
     - ``CH_CARR_PHASE``
     - RW
     - Carrier phase, 2^-32 cycle (8).
   * - +0x28, +0x2C
     - ``CH_START_LO/HI``
     - RW
     - First sample for a start command, ``LO`` [31:0] and ``HI`` [15:0].
   * - +0x30, +0x34
     - ``CH_CODE_FREQ_LO/HI``
     - RW
     - Code rate for hold mode, 2^-64 chip per sample (11).
   * - +0x38
     - ``CH_STATUS``
     - RO
     - [1:0] owner, [2] commit pending, [3] last commit cancelled, [4]
       overrun, [5] active, [7:6] mode, [8] PLL lock, [9] code lock, [10]
       cycle slip, [11] bit synchronization held, [12] secondary-code
       synchronization held, [13] symbol synchronization lost since the
       channel started (the rule is in the unit document of ``itz_sync``),
       [23:16] C/N0 in dB-Hz, [31:24] navigation symbols dropped.
   * - +0x3C
     - ``CH_COMMIT_AT``
     - RO
     - Sample index [31:0] of the boundary at which the last commit took
       effect.

Commands:

- Start (1) writes the whole initial context of an idle channel from the
  shadow, whatever the mask, and names its first sample (``CH_START``). The
  channel must be owned by the host and idle, otherwise the write is refused.
- Commit (2) sends the masked fields. They take effect together at one dump
  boundary, reported in ``CH_COMMIT_AT``. Which boundary depends on when the
  loop engine takes the commit. At that boundary each committed field
  replaces the loop's own value. Code phase and carrier phase fields in a
  commit are applied as steps added to the tracked values.
  The integration that starts at the boundary of a code phase step of ``s``
  chips holds its code periods less ``s`` chips, so a step of -0.5 chip
  lengthens it by half a chip and a step of +0.5 chip shortens it by half a
  chip. The next boundary is the code period end that
  completes that integration, and the secondary index follows the code back
  into the previous period when the step crosses the period end. A step
  forward past the next period end, which takes a step of nearly a whole
  period, counts that period end as one period of the new integration and
  moves the secondary index on by one. The ``itz_trk`` unit document gives
  the exact rule.
- Stop (3) stops the channel at its next block boundary.

Every command (start, commit, stop) is pending until the loop engine has
answered it, and ``CH_STATUS[2]`` shows it. A write to a shadow register or to
``CH_CTRL`` while a command of the channel is pending is refused with
``pslverr`` and leaves the pending set unchanged. A
channel that stops for any reason (stop command, overrun, release) with a
commit pending has that commit discarded, its pending bit cleared and
``CH_STATUS`` bit 3 set. Writes to a channel not owned by the host are
refused.

Interrupt sources
^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
   * - 0
     - Epoch records written for an epoch
   * - 1
     - Time mark record produced
   * - 2
     - Epoch tick dropped (epoch still open)
   * - 3
     - Snapshot capture done
   * - 4
     - Snapshot capture refused
   * - 5
     - Search done or aborted
   * - 6
     - Acquisition record accepted by the DMA
   * - 7
     - Channel overrun
   * - 8
     - Commit applied or cancelled
   * - 9, 10, 11
     - Error response, ring halted (measurement, navigation, acquisition)
   * - 12
     - Measurement record dropped (ring full)
   * - 13
     - Navigation symbol dropped (channel FIFO full)
   * - 14
     - Front-end error (strobes closer than 12 cycles)
   * - 15
     - Fine-acquisition error (candidate retired late)
   * - 16
     - AGC window completed
   * - 17
     - Symbol synchronization lost on a channel (``CH_STATUS[13]``)

Records
-------

Every record is 32 bytes, written as one INCR burst of four 64-bit beats.
Word ``k`` is bits ``[64k+63:64k]`` of the record and beat ``k`` of the burst.
Bits [7:0] of word 0 hold the record type.

Epoch record (type 0x01)
^^^^^^^^^^^^^^^^^^^^^^^^

==== ========== ===================================================
Word Bits       Field
==== ========== ===================================================
0    [8]        a tick was dropped since the previous epoch record
0    [63:32]    epoch number (epochs completed before this one, 0 first)
1    [47:0]     S_e, the index of the latched sample
2    [47:0]     channels whose latch is valid
3    [47:0]     channels active at S_e
==== ========== ===================================================

Channel measurement record (type 0x02)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

==== ========== ===================================================
Word Bits       Field
==== ========== ===================================================
0    [13:8]     channel
0    [16]       valid (0: stopped before it latched)
0    [17]       PLL lock
0    [18]       code lock
0    [19]       cycle slip since the previous epoch
0    [21:20]    mode
0    [31:24]    C/N0, dB-Hz
0    [63:32]    epoch number
1    [31:0]     code phase fraction at S_e, 2^-32 chip
1    [43:32]    code chip at S_e
1    [54:48]    secondary code index
2    [31:0]     carrier phase fraction at S_e, 2^-32 cycle
2    [63:32]    carrier cycle count at S_e
3    [63:0]     carrier frequency (Doppler) at S_e, 2^-64 cycle per sample
==== ========== ===================================================

Word 3 of the epoch record names the channels that run without a stop
waiting, and whose first sample is at or before S_e, two cycles after the
tick. A start or stop that reaches the tracking unit later counts from the
next epoch, so for a channel whose start or stop is pending
(``CH_STATUS[2]``) at the tick either outcome is possible. A channel of word
3 that stops before it reaches S_e has its bit of word 2 clear and its record
has valid clear.

The mode is the one the channel used at S_e, so a switch from fine to track
mode shows from the first epoch after its boundary. PLL lock, code lock and
C/N0 are latched for every channel in the cycle of the tick, as
``CH_STATUS[8]``, ``[9]`` and ``[23:16]`` read then, so they come from the
last loop update finished before the tick. The lanes take the samples in
blocks of 512 (samples ``512b`` to ``512b + 511``) and start a block only
when it is complete, so no dump that ends in the block that holds ``S_e``,
or later, reaches these fields, and a change after the tick shows in the
next epoch. The cycle slip flag covers every update up to the cycle in which
the record is built.
The C/N0 is the moments estimate of the last complete window (``itz_loop``
unit document). It does not depend on the carrier phase, and it reports the
correlator output, so the implementation loss of the front end and any code
or frequency error lower it.

Measurement accuracy
^^^^^^^^^^^^^^^^^^^^

The bounds below hold for a channel started by the host in track mode that
reports PLL lock, on a signal with constant Doppler rate, from ``1 / B_p``
after its first sample on (33 ms for a 30 Hz PLL), when its start values were
within 0.05 cycle of carrier phase, 0.5 Hz, 2 Hz/s and 0.05 chip of the
signal. Before that the start errors are still being removed, and a carrier
phase error of 0.048 cycle 6 ms after a start with a 0.03 cycle error is
normal. The carrier phase of a record (cycle count and fraction) is
compared with the change of the signal's carrier phase since the channel's
first sample, plus the fraction of the signal's phase at that sample. The loop
removes the start error, so a slipped cycle shows as an error of a whole
cycle. ``B_p``, ``B_f`` and ``B_d`` are the PLL, FLL and DLL bandwidths
of the channel's coefficient set (``w_p = B_p / 0.7845`` and ``w_f = B_f /
0.53`` as in the ``itz_loop`` unit document), ``T`` the integration time,
``d`` the early-late spacing in chips, and ``c`` the C/N0 as a ratio after an
implementation loss of 2 dB. For a 4,092-chip BOC(1,1) channel ``T`` is 4 ms
and ``d`` is 0.25 chip. With ``FE_IF_FREQ`` of zero, the requantization adds
to every channel a carrier phase offset that depends on the input level and
the shift (about -0.06 cycle for a 4-bit input at shift 6), and the carrier
phase bound holds after that offset.

.. list-table::
   :header-rows: 1

   * - Field
     - Standard deviation
     - Bound
   * - carrier phase
     - ``s_c = sqrt(B_p / c (1 + 1 / (2 T c))) / 2 pi`` cycle
     - ``5 s_c + 1/128`` cycle
   * - code phase
     - ``s_k = sqrt(B_d d / (2 c) (1 + 2 / ((2 - d) T c)))`` chip
     - ``5 s_k + 1/128`` chip, plus ``e_0 exp(-4 B_d t)`` for a start error
       ``e_0`` at time ``t`` after the start
   * - Doppler
     - ``s_f = G s_d`` Hz with ``s_d = sqrt(1 / (2 T c) (1 + 1 / (2 T c))) /
       2 pi`` cycle
     - ``5 s_f + 0.05`` Hz

The Doppler field is the NCO frequency. ``s_d`` is the noise of the phase
discriminator on one integration, and ``G`` is the Doppler noise gain of the
coefficient set in Hz per cycle, the root sum of squares of the Doppler
field's response to a phase discriminator error of one cycle in one update.
That response is the closed loop of the ``itz_loop`` filter steps, linearized,
with these properties of the loop as built:

- Every update sets the NCO from the second integration after the one it was
  formed from, because the lane integrates the next one while the engine
  works.
- The phase discriminator reads the mean phase error of the integration, and
  the FLL error is the change of that reading from the integration before.
  Through the integrators the FLL therefore acts on the phase error as a
  further proportional gain of ``1.414 w_f`` and integral gain of
  ``w_f^2``, and it adds no noise of its own.
- The Doppler field holds the proportional term ``2.4 w_p`` times the last
  phase error, and the rate carried forward.

``G`` depends on ``w_p``, ``w_f`` and ``T`` only, and
``doppler_sigma_hz()`` in ``dv/model/itz_model/track.py`` computes it from
the design gains. ``python3 dv/tb/loop/doppler_noise.py`` computes it from
the register values of the sets below, both as the sum of squares and as a
numerical integral of the transfer's spectrum, which agree to 0.01 Hz per
cycle and lie within 0.1 Hz per cycle of the design value.

.. list-table::
   :header-rows: 1

   * - Set
     - ``G`` (Hz per cycle)
     - ``s_f`` at 46 and 48 dB-Hz
     - Bound at 46 and 48 dB-Hz
   * - BOC(1,1), 25 Hz PLL, 10 Hz FLL, 4 ms
     - 135.2
     - 1.52 and 1.21 Hz
     - 7.66 and 6.09 Hz
   * - C/A, 35 Hz PLL, 25 Hz FLL, 1 ms
     - 187.9
     - 4.26 and 3.37 Hz
     - 21.35 and 16.91 Hz
   * - C/A, 30 Hz PLL, 5 Hz FLL, 1 ms
     - 109.7
     - 2.49 and 1.97 Hz
     - 12.49 and 9.90 Hz

In the loop model with a behavioral correlator (``python3
dv/tb/loop/loop_jitter.py --seeds 200 --dumps 300``, dumps 50 to 300 of a
start without errors) the BOC(1,1) set reads 1.21 Hz root mean square at 48
dB-Hz, where ``G s_d`` gives 1.21 Hz.

After a fine handover
"""""""""""""""""""""

A handover starts the loop with the errors of the fine record, which lie
outside the start conditions above: a carrier phase error of up to a quarter
cycle (the PLL discriminator is two-quadrant), the frequency error of the
record extrapolated to the switch, and its rate error, which in the
terrestrial build is the whole rate of the signal. The bounds apply to such a
channel when it reports PLL lock and from ``t_s`` after the switch on. ``t_s``
is the time from which the Doppler field's response to these three errors,
added with their worst signs, stays below ``s_f / 2``, computed with the same
linearized loop (``settling_s()`` in ``dv/model/itz_model/track.py``). The
rest of the bound, at least ``4.5 s_f``, is left to the noise.

For the BOC(1,1) set at 48 dB-Hz, a quarter cycle and a frequency error of 2
Hz give ``t_s`` of 84 ms without a rate error, 112 ms with 62.5 Hz/s (half a
rate bin at ``NB0 = 8``), 188 ms with 194 Hz/s and 216 ms with 450 Hz/s.

Time mark record (type 0x03)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

==== ========== ===================================================
Word Bits       Field
==== ========== ===================================================
0    [8]        a time mark was lost before this one
0    [63:32]    time mark number
1    [47:0]     index of the last sample strobed at or before the edge
2    [15:0]     core cycles from that strobe to the edge
==== ========== ===================================================

The edge is the cycle ``E`` at the end of which ``time_mark`` is sampled
high, when it was sampled low at the end of cycle ``E - 1``. An edge is
counted only when that low sample was taken in a cycle with ``rst_n`` high,
so a mark that is high when reset ends or that rises in the first cycle with
``rst_n`` high is ignored. The first edge counted after reset has ``E`` at
least one cycle after the first cycle with ``rst_n`` high. An edge less than
four cycles after the last counted edge (``E2 - E1 < 4``) is ignored as well.
An ignored edge writes no record, does not advance the time mark number and
is not counted as lost. Marks whose rising edges are at least five cycles
apart, and that stay high and low for at least two cycles each, are all
recorded. A time mark record goes ahead of any epoch record that waits at the
same time, so it can fall between the records of one epoch.

Only strobes that the front end accepts count. A mark taken while the front
end is disabled, or before its first accepted sample, has free index and
offset fields. The time mark number counts the time mark records produced
before this one, so a mark lost on the full queue takes no number, and a
record dropped by the ring keeps its number.

Navigation record (type 0x04)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

==== ========== ===================================================
Word Bits       Field
==== ========== ===================================================
0    [13:8]     channel
0    [19:16]    symbol count n (1 to 8)
0    [20]       bit edge from fine acquisition (else from bit sync)
0    [63:32]    symbol number of symbol 0
1    [47:0]     sample index of the start of symbol 0
2    [63:0]     soft symbols 0 to 3, 16 bits each, symbol 0 in [15:0]
3    [63:0]     soft symbols 4 to 7
==== ========== ===================================================

Channels with symbols waiting are served round robin, one record at a time,
so the records of different channels interleave, and the records of one
channel are in symbol order.

Handover record (type 0x05)
^^^^^^^^^^^^^^^^^^^^^^^^^^^

==== ========== ===================================================
Word Bits       Field
==== ========== ===================================================
0    [10:8]     status: 0 pass, 1 fail, 2 late, 3 aborted, 4 coarse only,
                5 not handed over
0    [15:11]    bit edge b0
0    [21:16]    channel
0    [27:22]    code slot
0    [47:32]    search id
0    [54:48]    hypothesis index
0    [63:56]    candidate sequence number within the search
1    [47:0]     reference sample: for pass and fail the first sample of
                R(0), which is the first code epoch at or after the fine
                start sample (for a 4,092-chip code the first of chips 0,
                1,023, 2,046 and 3,069), otherwise the fine start sample
1    [63:48]    rate statistic (unit document of ``itz_facq``)
2    [31:0]     code phase fraction at the reference sample, 2^-32 chip
2    [43:32]    code chip at the reference sample
2    [63:48]    residual statistic
3    [31:0]     Doppler at the reference sample, 2^-8 Hz, two's complement
3    [63:32]    Doppler rate, 2^-8 Hz/s, two's complement
==== ========== ===================================================

The 16-bit statistic fields saturate at 0xFFFF. The channel field is 63 when
no channel was held. A coarse-only record (status 4) is written when fine
acquisition is disabled. It carries the identity fields, the fine start sample
of the search as reference sample, the candidate's code phase propagated to
that sample (as for a fine start), and the coarse Doppler with a zero rate,
with zero statistics and bit edge. Late, aborted and not-handed-over records
have the same layout with their own status. Fine acquisition writes a
not-handed-over record (status 5) for a candidate whose signal it cannot
place in fine mode. The unit document of ``itz_facq`` lists these cases.

Rings and DMA
-------------

The DMA serves the three rings round robin, one record at a time. A record is
written at ``base + 32*(wr mod size)``. Bursts never cross a 4 KB boundary
because records are aligned. Up to four records are outstanding on AXI. The
write index of a ring advances only after the B response of its record, and
records of one ring complete in order. A ring is full when
``wr - rd == size`` (modulo 2 x size).

.. list-table::
   :header-rows: 1

   * - Ring
     - When full
   * - Measurement
     - The record is dropped and counted, interrupt bit 12.
   * - Navigation
     - Records wait. Symbols stay in the per-channel FIFOs until those
       overflow (dropped and counted per channel, interrupt bit 13).
   * - Acquisition
     - Records wait, which holds the handover queue.

Each ring has its own four-entry replay buffer. An error response (SLVERR or
DECERR) halts that ring only. The failed record and every later record of
that ring stay in its replay buffer, the other rings go on, and the shared
AXI slot is released when the B response arrives, error or not. Writing
``RING_CTRL.restart`` writes the held records again, starting with the failed
one, at their original indices. A restart written while records of the ring
are still outstanding takes effect after their responses have arrived, and
one written while the ring is not halted does nothing. Setting
``RING_CTRL.enable`` on a disabled ring resets ``RING_WR`` to zero and
clears the halt. ``RING_STATUS[1]`` is set when the records in memory plus
those held reach the size.

Disabling a ring drops its held records and sets the drop count to their
number. Held records whose writes were already issued count as dropped
although those writes still complete in memory, ``RING_WR`` keeps its value,
and the ring takes no record until their responses have arrived. A record
offered in the cycle in which the disable takes effect is not taken, and a
measurement record dropped in that cycle is counted in the new count.
While the measurement ring is disabled, every record offered to it is
dropped and counted as on a full ring, with interrupt bit 12, so the drop
count read after it is enabled again includes them. The navigation and
acquisition rings hold their records while disabled. ``RING_BASE`` and
``RING_SIZE`` must be written only while the ring is disabled. A ``RING_RD`` write that makes room in a full ring counts from the
cycle after it takes effect, so a measurement record offered up to that
cycle is dropped.

Front-end arithmetic
--------------------

Sample ``n`` (counted from the front end enable) with input bits ``b`` is
``x = sext(fe_x[b-1:0])``, mapped to the odd value ``v = 2x + 1`` (range -15
to 15 for four bits). The IF NCO phase is ``phi_n = (n * FE_IF_FREQ) mod
2^32``. The wipe-off table ``W[p] = (C[p], S[p])`` for ``p = phi[31:26]`` has
``C[p] = round(31 cos(2 pi (p + 0.5)/64))`` and ``S[p] = round(31 sin(2 pi
(p + 0.5)/64))``. The product is ``(vi + j vq)(C - j S)``, so
``yi = vi C + vq S`` and ``yq = vq C - vi S``. Each is requantized as
``clamp(floor((y + h) / 2^s), -7, 7)`` with ``s`` = ``FE_CFG`` shift and
``h = 2^(s-1)`` (zero when ``s = 0``). The result is a 4-bit two's complement
sample. Rounding of table values is half away from zero.

The sample ring holds 4,096 samples in 512 words of 64 bits. Word ``w`` holds
samples ``8w`` to ``8w+7`` (modulo 4,096). Sample ``8w + j`` sits in bits
``[8j+7:8j]`` with I in the upper and Q in the lower nibble.

Resampler arithmetic
--------------------

For each input sample ``y`` the sideband NCO phase ``psi`` (32 bits, starting
at zero at enable) selects ``W[psi[31:26]]`` and the product ``u = y (C - j
S)`` is formed as above. ``u`` is added to the accumulator, then the rate NCO
adds ``RS_RATE`` to its 32-bit phase. When that addition carries out of bit
31, the accumulator ``a`` is output as ``clamp(floor((a + h) / 2^r), -7, 7)``
per rail (``r`` = ``RS_CFG`` shift, ``h`` as above) and cleared. The sideband
NCO then adds ``RS_SB_FREQ``.

Both resampler NCOs and the accumulator restart at the sample whose index is
zero (the first sample after the front end is enabled). A capture starts with
the first input sample after the next dump, so its first snapshot sample is
a whole output period. The capture starts after the first output period
that ends with a sample strobed no earlier than three cycles before the
first access cycle of the ``SNAP_CTRL`` go. The snapshot holds samples in
the ring format above (8 per word), word 0 first.

FFT arithmetic
--------------

The FFT of ``N = 2^L`` points (L = 6 to 14) works on 18-bit signed I and Q.
It is an in-place decimation-in-frequency transform. When L is odd the first
pass is radix 2 and every later pass is radix 4. When L is even every pass is
radix 4. The number of passes is ``P = ceil(L/2)``.

Pass ``p`` of span ``S`` (``S = N/2`` for a first radix-2 pass, otherwise
``N/4`` divided by four for every radix-4 pass before it, and by two for a
radix-2 pass) processes, for every group base ``g`` (a multiple of ``2S`` or
``4S``) and every ``j`` in ``0..S-1``:

- Radix 2: ``a0 = A[g+j]``, ``a1 = A[g+j+S]``. ``y0 = a0 + a1``, ``y1 = (a0 -
  a1) * w(j * N/(2S))``.
- Radix 4: ``ak = A[g+j+kS]``. ``t0 = a0 + a2``, ``t1 = a0 - a2``, ``t2 =
  a1 + a3``, ``t3 = -j (a1 - a3)`` (``+j`` for the inverse). ``y0 = t0 + t2``,
  ``y1 = t1 + t3``, ``y2 = t0 - t2``, ``y3 = t1 - t3``. Then ``A[g+j+mS] =
  y_m * w(m * j * N/(4S))`` for m = 0 to 3.

The inputs ``ak`` are the stored values shifted right by the pass shift
``s_p`` with rounding ``(a + 2^(s_p-1)) >> s_p`` (arithmetic, nothing when
``s_p = 0``). Sums and differences are exact. The twiddle product of ``y``
and ``w = wr + j wi`` is ``((yr wr - yi wi) + 2^15) >> 16`` and ``((yr wi +
yi wr) + 2^15) >> 16`` with arithmetic shifts. A product by ``w(0)`` is not
formed and ``y`` is stored as it is.

Twiddles come from two 64-entry tables. For ``k`` in ``0..16383`` let ``q =
k >> 12``, ``a = (k >> 6) & 63`` and ``b = k & 63``. ``Cw[a] =
rnd(65536 exp(-j 2 pi 64a/16384))`` and ``Fw[b] = rnd(65536 exp(-j 2 pi
b/16384))`` per component, rounding half away from zero. ``u = Cw[a] Fw[b]``
with the product rule above (``+2^15``, ``>> 16``). ``w(k)`` is ``u``
rotated by ``(-j)^q`` exactly (``-j (x + j y) = y - j x``). For a transform
of N points the index is ``k * 16384/N``. The inverse transform uses the
conjugate ``wr - j wi`` of the forward twiddle.

Block floating point: the first pass has ``s_0 = 0`` and the client must
keep ``|I|, |Q| < 2^14`` (an assertion checks it). Each pass records ``M_p``,
the largest ``max(|I|, |Q|)`` it writes. The next pass uses ``s_{p+1} =
max(0, bitlen(M_p) - 14)``, where ``bitlen(0) = 0``. The job exponent is
``E = sum of s_p``, so the true transform is the output times ``2^E``. The
inverse is not divided by N.

After the last pass, position ``i`` holds bin ``rho(i)``: write ``i`` in the
mixed radix of the passes with the first pass's digit most significant, and
reverse the digit order. A batch of ``B`` transforms of ``N`` points
(``B * N <= 16384``) keeps transform ``t`` at positions ``t*N`` to
``t*N + N - 1``.

Stream order. Input beat ``n`` of transform ``t`` (``n = 0..N/4-1``) carries
in lane ``k`` (bits ``[36k+35:36k]``, I in the upper 18 bits) the sample
``x_t[n + k*N/4]``. Transforms follow in order. Output beat ``m`` of
transform ``t`` carries positions ``4m`` to ``4m+3`` of that transform, in
lanes 0 to 3, and ``out_index`` lane ``k`` (bits ``[14k+13:14k]``) gives
``t*N + rho(4m+k)``. Beats leave in increasing ``m``, then ``t``. All beats
of a job carry the job exponent in ``out_exp`` and the last beat has
``out_last``.

Coarse search arithmetic
------------------------

Hypothesis ``h`` (0 to count - 1) has Doppler ``d_h = SRCH_DOP_START + h *
SRCH_DOP_STEP`` in 2^-16 bin. Its bin rotation is ``r_h = d_h >>> 16`` and
its sub-bin offset ``f_h = d_h & 0xFFFF``. Hypotheses with the same ``f_h``
form a sub-bin class. Groups are formed in hypothesis order within each
class, with at most ``16384/N`` hypotheses a group, classes in the order of
their first hypothesis.

Code spectrum. The code sample ``c[n]`` for ``n = 0..N-1`` is the chip at
index ``floor(n * SRCH_CODE_INC / 2^32) mod len`` of the slot, as +1 or -1,
times the BOC subcarrier sign when the slot is BOC (``-1`` when bit 31 of the
code NCO fraction ``(n * SRCH_CODE_INC) mod 2^32`` is set) and the search
sideband mode is 0. The FFT input is ``8191 c[n]`` on I, zero on Q. The
spectrum ``C`` with exponent ``E_c`` is kept.

Signal spectrum. Block ``b`` (0 to K-1) of the snapshot is samples ``b*N``
to ``b*N + N - 1``. Sample ``x[n]`` (4-bit I and Q, index ``n`` within the
block) is multiplied by ``W[phi_n[31:26]]`` conjugated, with ``phi_n = (n *
(f_h << (16 - L))) mod 2^32`` as in the front end, giving the exact FFT
input. The spectrum ``S`` with exponent ``E_s`` is kept for the group.

Correlation. For hypothesis ``h``, mask ``m`` and sideband offset ``o``
(``0`` in mode 0, ``+SB_ROT`` in mode 1, ``-SB_ROT`` in mode 2, both in mode
3), the IFFT input at bin ``k`` is ``Y[k] = (S[(k + r_h + o) mod N] *
conj(C[k]) + 2^20) >> 21`` per component (arithmetic shift), and zero when
``k`` lies outside ``[lo_m, hi_m]``. The product is rounded, because the
bias of a floor (about -0.4 LSB in every bin) is gathered by the inverse
transform into a false peak at code offset zero. A mask with ``lo > hi``
keeps nothing, so a piece never wraps through bin 0. Each inverse transform is
its own FFT job with its own exponent. Jobs are accumulated in the order
block, mask, sideband, with ``+SB_ROT`` before ``-SB_ROT`` in mode 3. The IFFT output ``z`` with exponent
``E_i`` has total exponent ``E = E_s + E_c + 21 + E_i``.

Accumulation. The power ``P[n] = (zr^2 + zi^2) >> 10`` (floor) has exponent
``e = 2E + 10``. Each plane has one 32-bit cell per code offset ``n`` and a
plane exponent ``e_a``. The first job of a plane stores ``P`` and sets
``e_a = e``. A later job sets ``e' = max(e_a, e)`` and stores ``(cell >>
(e' - e_a)) + (P >> (e' - e))`` (shifts of 32 or more give zero). A cell that would exceed
2^32 - 1 saturates at 2^32 - 1.

Detection, on the last job of a plane (last block, last mask, last
sideband): the peak ``v1`` is the largest cell with the lowest index on ties,
at code offset ``n1``. The second peak ``v2`` is the largest cell whose
circular distance from ``n1`` exceeds the dedup window, or 0 when no cell
lies outside the window. The plane sum ``Σ``
is the 48-bit sum of all cells. The hypothesis is detected when ``(v1 << L)
* 256 >= SRCH_THRESHOLD * Σ``.

Deduplication. When all planes are done, a detected hypothesis ``h`` is
dropped when hypothesis ``h-1`` or ``h+1`` is detected with a peak offset
within the dedup window (circular distance) and a larger aligned peak, or
an equal aligned peak and a lower index. Aligned peaks are ``v1 >> (e_max -
e_a)`` where ``e_max`` is the larger of the two plane exponents. Survivors
enter the candidate queue in hypothesis order.

Candidate record (``cand_data``, 384 bits): [15:0] search id, [22:16]
hypothesis, [29:24] slot, [47:32] code offset ``n1`` (resampled samples),
[79:48] ``d_h`` (2^-16 bin), [111:80] Doppler in 2^-8 Hz
(``SRCH_DOP_START_HZ + h * SRCH_DOP_STEP_HZ``), [143:112] ``v1``, [175:144]
``v2``, [183:176] ``e_a``, [231:184] snapshot tag sample, [239:232] log2 N,
[287:240] fine start sample of the search, [319:288] snapshot tag phase,
[351:320] ``SRCH_CODE_INC`` of the search, [364:352] code length of the slot
in chips, [365] BOC flag of the slot, [367:366] sideband mode, [381:368]
``SB_ROT``. Bits [383:382] are zero. The code length and BOC flag are the
values the search read from the slot, so a later ``CODE_LEN`` write does not
change the candidates already queued.

Unit documents
--------------

The unit documents in ``doc/units`` add the arithmetic of tracking, the loop
engine, symbol sync and fine acquisition.
