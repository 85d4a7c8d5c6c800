Code memory (``itz_code``)
==========================

The code memory holds 64 code slots of up to 4,092 chips with their length,
subcarrier flag and secondary code. It is loaded from the register port,
either with data words or with the built-in C/A generator, and it serves
128-chip windows to the eight tracking lanes, the coarse search and symbol
sync.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Content
     - Storage
     - Organization
   * - Chips
     - ``itz_ram_1rw`` 4,096 x 64
     - Slot ``s``, word ``w`` at address ``64 s + w``. Chip ``c`` of a slot is
       bit ``c & 63`` of word ``c >> 6``. A set bit means chip value -1.
   * - Secondary code chips
     - ``itz_ram_1r1w`` 64 x 100
     - One row per slot, chip ``k`` in bit ``k``.
   * - Length, subcarrier flag, secondary length, secondary row written
     - Flops, 64 x 22 bits
     - Reset to zero.

The RAMs are not reset. After a reset every slot has length zero and must be
loaded again before it is read, although the chips stay in the RAM.

Reads before the first write
----------------------------

The reads below can meet RAM contents that were never written since reset.
None of them reaches an answer.

.. list-table::
   :header-rows: 1

   * - Instance (below ``itz_gnss``)
     - Read
     - Why it is harmless
   * - ``u_code.u_code_ram``
     - Window of a slot of length zero
     - The window is answered as zero chips, so a slot that was never loaded
       since reset gives a defined answer.
   * - ``u_code.u_code_ram``
     - Words past the chips of a window
     - The third word and word 0 of a request are read whether they are
       needed or not. The window assembly discards every bit at or above the
       slot length, so their contents never reach the answer.
   * - ``u_code.u_code_ram``
     - Other half of a chip word in a data write
     - Written back unchanged. It is either loaded by its own write or lies
       at or above the slot length.
   * - ``u_code.u_mask_ram``
     - Secondary row
     - A flag per slot, reset to zero, is set by the row's first write. Until
       then the read service answers zeros and a write merges its piece into
       zeros, so pieces that are never written read as zero.

Chips below the length that were never written are answered as the RAM
holds them. You must load every chip of a slot before a channel or a search
uses it. The read-before-write checker of the top-level tests cannot tell
these reads from the listed ones, because it works per instance.

Loading
-------

A write is held on ``wr_valid`` until ``wr_ack``. The unit checks the write
when it accepts it. A write is refused with ``wr_err`` in the ``wr_ack``
cycle, and nothing changes, when the slot is in use (its bit in
``slot_busy_trk`` is set, or ``search_busy`` is high and ``search_slot`` names
it) or when the write itself is not valid.

.. list-table::
   :header-rows: 1

   * - ``wr_kind``
     - Write
     - Acknowledge
   * - 0
     - 32 chips ``wr_data`` at chips ``32 p`` to ``32 p + 31``, ``p`` =
       ``wr_index``. The RAM has no write mask, so the 64-bit word is read,
       merged and written back.
     - At most 11 cycles after ``wr_valid`` rises.
   * - 1
     - Length ``wr_data[12:0]`` and subcarrier flag ``wr_data[16]``. A length
       below 128 or above 4,092 is refused.
     - Next cycle.
   * - 2
     - Generate 1,023 C/A chips from the G2 state ``wr_data[9:0]`` and set the
       length to 1,023. The subcarrier flag is not changed.
     - Next cycle, then ``gen_busy``.
   * - 3
     - Secondary length ``wr_data[6:0]``.
     - Next cycle.
   * - 4
     - Secondary chips ``32 k`` to ``32 k + 31`` from ``wr_data``, ``k`` =
       ``wr_index[1:0]``. For ``k = 3`` only ``wr_data[3:0]`` (chips 96 to
       99) is used. This is also a read-modify-write.
     - At most 4 cycles.
   * - 5 to 7
     - Refused.
     - Next cycle.

Generator
---------

The generator has two 10-bit shift registers. Bit ``k`` holds stage ``k + 1``,
and each step shifts every stage up by one and loads stage 1 with the
feedback.

.. list-table::
   :header-rows: 1

   * - Register
     - Polynomial
     - Feedback into stage 1
     - Start
   * - G1
     - 1 + x^3 + x^10
     - stage 3 xor stage 10
     - All ones
   * - G2
     - 1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10
     - stages 2, 3, 6, 8, 9 and 10 xored
     - ``wr_data[9:0]``

Chip ``n`` is stage 10 of G1 xor stage 10 of G2 after ``n`` steps. Because G1
gives ones for its first ten chips, the G2 state that yields a code is the
complement of the code's first ten chips, with chip 0 in bit 9 and chip 9 in
bit 0. PRN 1 starts with 1100100000 (octal 1440), so its G2 state is
``0x0DF``. PRN 24 (octal 1706) gives ``0x039`` and PRN 7 (octal 1131)
gives ``0x1A6``.

The generator makes one chip per cycle for 1,024 steps. Chip 1,023 equals
chip 0 and fills the last bit of word 15. Each finished 64-chip word is
written in the next shared phase (below). ``gen_busy`` rises in the cycle
after the generate write is accepted and stays high for at most 1,030
cycles. Any write that arrives while ``gen_busy`` is high waits until it
falls. Reads of other slots go on during generation.

Read service
------------

The RAM works in a fixed frame of five cycles. Phases 0 to 3 read the four
words of one request, and phase 4 is shared by the write engine and the
generator. The arbiter picks the next request in phase 4, round robin over
the clients that request and are not already in flight. A request
therefore starts every five cycles.

A window from chip ``c`` of a slot of length ``L`` is built from words
``c >> 6``, ``(c >> 6) + 1``, a third word and word 0 of the slot. Let
``d = L - c``. When ``d >= 128`` the window is bits ``c & 63`` onward of the
first three words. When ``d < 128`` the window wraps: bits below ``d`` come
from the linear part and bits from ``d`` up hold chips 0 onward, shifted
into place. For ``d < 64`` the third word is word 1 of the slot, because the
linear part then fits into two words and the wrapped part can need two. Word
addresses wrap inside the slot. The window is correct for every length from
128 to 4,092, and ``rd_chip`` must be below the length.

.. list-table::
   :header-rows: 1

   * - Cycle after the grant
     - Work
   * - 1
     - First word read, slot length, wrap distance and attributes looked up,
       secondary row read.
   * - 2 to 4
     - Three more word reads.
   * - 6
     - Window shifted and merged into the output registers.
   * - 7
     - ``rd_ack`` and the response bus.

The response (``rd_window``, ``rd_len``, ``rd_boc``, ``rd_sec_len``,
``rd_sec_mask``) is valid in the ``rd_ack`` cycle and held until the next
answer. Bits of ``rd_sec_mask`` at and above the secondary length hold
what was written there, or zero.

The worst-case latency from the first cycle of ``rd_req`` to ``rd_ack`` is
``5 N + 6`` cycles for ``N`` clients, that is 56 cycles for 10 clients. A
request that arrives just after phase 4 waits 4 cycles, nine other clients
are served ahead of it in 45 cycles, and its answer comes 7 cycles after its
grant. The assertion ``a_latency`` in ``dv/sva/itz_code_sva.sv`` checks the
bound for every client.

Verification
------------

Run the unit test with ``make unit U=code``. ``dv/tb/code/gen_vectors.py``
produces the load commands and the slot image they must leave. Its C/A
codes come from the classic phase-selector generator (G2 taps per PRN) and
are checked against the published first ten chips of PRNs 1 to 32. The
testbench computes every expected window bit by bit as chip
``(c + k) mod L`` of the image.

.. list-table::
   :header-rows: 1

   * - Case
     - Content
   * - Generator
     - PRNs 1, 24 and 7 generated, first chips compared with the published
       octal values, all 1,023 chips compared through window reads.
   * - Data loading
     - Lengths 128, 129, 256, 300, 1,000, 1,023, 2,047 and 4,092 (three
       with the subcarrier flag), data written over a generated code, secondary
       codes of 4, 20, 25 and 100 chips, a 25-chip code with only its first
       piece written and a secondary length without any mask write. All 100
       mask bits are compared, unwritten bits against zero.
   * - Random reads
     - 10 clients, 400 reads each with random gaps, start chips biased to
       the wrap region, while slot 63 is loaded and refused writes arrive.
   * - Refused writes
     - Each kind on a slot busy in tracking or in search, lengths 0, 100 and
       4,093, kind 5. A search on another slot does not refuse.
   * - Generation
     - A data write issued right after a generate waits for ``gen_busy``.
   * - Latency
     - All clients requesting at once, at five frame alignments.
   * - Reset
     - Reset with all clients requesting, a write in the first cycle after
       it, and reads of a slot loaded before the reset.
   * - Empty slots
     - Reads of slot 62 before any load and of slot 5 after the reset (its
       length is zero again) give zero chips, length and mask.

The result of the last run was ``PASS code``. The measured worst read
latency was 56 cycles (bound 56), the worst write acknowledge outside
generation was 11 cycles and the longest ``gen_busy`` was 1,029 cycles.
