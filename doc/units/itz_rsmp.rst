Resampler and snapshot (``itz_rsmp``)
=====================================

The resampler takes the front-end samples at the input rate, shifts them by
the sideband NCO, and sums them over each output period of the rate NCO. One
4+4-bit sample leaves per period, at 2.048 or 4.096 Msps for any input rate
from 8.184 to 32.736 Msps. A capture command stores the resampled stream in
the 64 KB snapshot, which the coarse search then reads. The arithmetic is the
one given under "Resampler arithmetic" in the interface specification.

Datapath
--------

Every ``smp_valid`` starts a sample down a seven-stage pipeline that accepts
one sample per cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Sideband table index ``psi[31:26]``, rate NCO add and its carry, capture
       control. The sideband NCO adds ``cfg_sb_freq`` after the sample.
   * - 1
     - Table lookup in ``itz_wipe_table``. Stages 1 to 3 are the
       ``itz_wipe_mix`` mixer of the front end, with the capture flags
       carried alongside.
   * - 2
     - Four products of the 4-bit sample and the 6-bit table values.
   * - 3
     - ``u = y (C - j S)``.
   * - 4
     - Accumulator add (18 bits per rail). On a carry of the rate NCO the sum
       is the output and the accumulator is cleared.
   * - 5
     - Requantization ``clamp(floor((a + h) / 2^r), -7, 7)`` in
       ``itz_fe_requant``.
   * - 6
     - Packing of eight samples into a 64-bit word and the snapshot write.

You set ``RS_RATE`` to ``round(2^32 * f_out / f_in)`` and ``RS_SB_FREQ`` to
``round(2^32 * f_sb / f_in)`` (two's complement for -1.023 MHz). Examples from
the unit test:

.. list-table::
   :header-rows: 1

   * - Input rate
     - Output rate
     - ``RS_RATE``
     - ``RS_SB_FREQ`` at +1.023 MHz
   * - 8.184 Msps
     - 2.048 Msps
     - 0x40100401
     - 0x20000000
   * - 8.184 Msps
     - 4.096 Msps
     - 0x80200802
     - 0x20000000
   * - 32.736 Msps
     - 2.048 Msps
     - 0x10040100
     - 0x08000000
   * - 32.736 Msps
     - 4.096 Msps
     - 0x20080201
     - 0x08000000

The accumulator holds at least 301 input samples of full scale per output
period, so ``RS_RATE`` must be at least 2^32/301 (0x00D9BA43). Smaller values
can wrap the accumulator. The supported rates need at most 16 samples per
period.

Both NCOs and the accumulator start from zero after reset and at every
sample whose ``smp_count`` is zero, which is the first sample after the front
end is enabled. The configuration inputs are used as the sample passes, so
you should change them only while no capture runs.

Snapshot capture
----------------

The snapshot is one ``itz_ram_1rw`` of 8,192 x 64 words. Word ``w`` holds
snapshot samples ``8w`` to ``8w + 7``, sample ``8w + j`` in bits
``[8j+7:8j]`` with I in the upper nibble.

``snap_cmd_valid`` with ``snap_cmd_words`` starts a capture of that many
words. Zero and any value above 8,192 capture 8,192 words. The capture
waits for the first output period that ends with an input sample arriving
after the command cycle. The input sample after that one is the first sample
of the capture, so every snapshot sample is a whole output period. At that
sample the tag registers take:

.. list-table::
   :header-rows: 1

   * - Tag
     - Value
   * - ``snap_tag_epoch``
     - ``epoch_count`` in the ``smp_valid`` cycle of that sample.
   * - ``snap_tag_sample``
     - ``smp_count`` of that sample.
   * - ``snap_tag_phase``
     - The rate NCO phase before ``RS_RATE`` was added for that sample.

``snap_busy`` is high from the cycle after the accepted command until the
last word is written. ``snap_done`` pulses in the cycle where ``snap_busy``
falls, seven cycles after the ``smp_valid`` of the last input sample of the
capture. The snapshot then holds the new data.

A command while ``search_busy`` is high or while a capture runs is refused.
``snap_refused`` pulses in the next cycle and nothing else changes. The tag
registers keep the values of the last capture until the next capture starts.
A reset ends a capture without ``snap_done``.

``snap_valid`` is high from the ``snap_done`` cycle until the next accepted
command, and reset clears it. ``snap_words`` holds the words of that capture
(the command length, with 0 and values above 8,192 taken as 8,192). The
coarse search refuses a go unless ``snap_valid`` is high and ``8 *
snap_words`` covers its K times N samples, so it never reads a word that the
last capture did not write. ``itz_host`` keeps its own ``SNAP_STATUS[1]``,
which rises one cycle after ``snap_valid``.

The read port (``snap_rd_en``, ``snap_rd_addr``, ``snap_rd_data``) belongs
to the coarse search while ``snap_busy`` is low, with data in the cycle after
the enable. A read during a capture is not allowed because a capture write in
the same cycle takes the RAM port and the read is lost. The assertion
``a_no_read_in_capture`` flags it.

Verification
------------

Run the unit test with ``make unit U=rsmp``. ``dv/tb/rsmp/gen_vectors.py``
is a Python model written from the interface specification. It gives the
snapshot words and the tag of each case. The testbench drives the input
samples directly, issues the commands, reads the whole snapshot back and
compares it with the model. After every capture it checks ``snap_valid``
and ``snap_words`` against the length of the model, and that ``snap_valid``
is low while a capture runs and after a reset. ``dv/sva/itz_rsmp_sva.sv`` is
bound during the test.

.. list-table::
   :header-rows: 1

   * - Case
     - Input, output, sideband
     - Content
   * - 0
     - 8.184, 2.048, none
     - 64 words, strobe spacing 52 cycles.
   * - 1
     - 32.736, 4.096, +1.023 MHz
     - 128 words, spacing 13 cycles.
   * - 2
     - 32.736, 2.048, -1.023 MHz
     - 100 words, a command refused during ``search_busy`` and one refused
       during the capture.
   * - 3
     - 8.184, 4.096, +1.023 MHz
     - 40 words, periods of one and two input samples.
   * - 4
     - 32.736, 4.096, +1.023 MHz
     - Reset during a capture. ``snap_busy`` must fall without
       ``snap_done``.
   * - 5
     - 32.736, 4.096, -1.023 MHz
     - The full snapshot (length 0, 8,192 words), tag index above 2^40.
   * - 6
     - 32.736, 2.048, +1.023 MHz
     - Random spacing of 13 to 40 cycles and a restart of ``smp_count``
       at zero before the capture.

Every case starts with a reset and sends its first sample in the first cycle
after it. The result of the last run was ``PASS rsmp`` (7 cases, 8,556
snapshot words compared). Not tested: a change of configuration during a
capture.
