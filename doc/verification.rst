Top-level verification
======================

The top-level testbench ``tb_itz_gnss`` drives ``itz_gnss`` through its
ports only. It was written from the interface specification and the unit
documents, without the RTL bodies. Expected values come from the reference
models in ``dv/model`` or from the arithmetic of the specification, computed
in the testbench, and never from the design.

The testbench contains:

- an APB4 master that drives and samples on the falling clock edge, checks
  that every access has at least one wait state and at most 16 (1,030 for
  code-loading writes while the generator runs), and replays register
  scripts,
- a sample driver that strobes samples from a file at a programmable
  average spacing, never closer than 12 cycles,
- an AXI4 write slave memory (``itz_axi_mem``) with random AW, W and B
  backpressure and an error response on chosen burst addresses,
- a check that ``PREADY``, ``irq``, ``AWVALID`` and ``WVALID`` stay low while
  reset is held,
- a cycle watchdog, progress lines every 500,000 cycles, and ``MEASURE``
  lines for figures.

The bound checkers are the APB and AXI protocol checkers on the top-level
ports, and the checkers of ``itz_fe``, ``itz_rsmp``, ``itz_code``,
``itz_fft``, ``itz_cacq``, ``itz_facq``, ``itz_trk``, ``itz_loop``,
``itz_sync``, ``itz_meas`` and ``itz_host``, so every top-level test runs
with every unit assertion on.

Running the tests
-----------------

You run one test with ``scripts/run_tests.sh top:<name>`` for the
high-dynamic build and ``scripts/run_tests.sh top_terr:<name>`` for the
terrestrial build, which compiles the same testbench with
``+define+TERRESTRIAL``. The script builds once into ``build/top`` (or
``build/top_terr``), calls ``dv/tb/top/gen_vectors.py`` to write the
vectors of the test, and runs it in ``build/top/<name>``. A test ends with
``TEST PASSED`` or stops with ``$fatal``. A mismatch that is a known issue
prints ``KNOWN <test>: <reason>`` and does not fail the run.

The vectors come from ``dv/model/gen_top_acq.py``, with the search id of the
first search after reset (1). The expected coarse-only and late records are
computed with ``facq.dispatch`` and ``facq.handover_record`` from the
candidate fields as the hardware carries them (32-bit Doppler word), and
``late`` and ``repeat`` move the fine start 10,000 samples past the end of
the snapshot samples, so the first eight candidates find free slots.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 12 48 20 20

   * - Test
     - Stimulus and checks
     - Covers
     - Status
   * - ``regs``
     - Access held open during reset, reads of ``ID`` and ``BUILD`` in the
       first cycle after reset, reset values of every status and ring
       register, read-back of every read-write register with two patterns,
       ring size 0 to 16, code length range, all 16 byte-strobe patterns,
       21 unmapped addresses (read and write), 27 read-only registers
       (write refused, value unchanged), a go without its byte, a refused
       search, interrupt raw, enable, status and write-one-to-clear through
       a strobe error, channel claim and release, shadow writes refused on a
       free channel, the sample count, epoch records with no channel, and a
       reset with an APB write in its access phase, samples, an epoch tick
       and two stalled AXI records, followed by a read in the first cycle and
       new records from index 0
     - reset, APB and register map of the interface specification
     - passes
   * - ``acq_r8``
     - C/A signal with two PRNs at 8.184 Msps strobed every 51.9 cycles on
       average, front end, resampler, snapshot of 4 blocks, search of 41
       hypotheses, AXI backpressure of 30 % on every channel. The snapshot
       tag, ``SRCH_STATUS``, the candidate count, the search id, the
       acquisition ring write index, the interrupt bits and every
       coarse-only record bit for bit against the model
     - acquisition results bit-identical to the model
     - passes, with the known issue on the record layout
   * - ``acq_r32``
     - as ``acq_r8`` at 32.736 Msps, strobes 12 or 13 cycles apart
     - as above
     - passes, with the known issue on the record layout
   * - ``search_time``
     - target search (N = 2,048, K = 10, +-10 kHz at 500 Hz steps, 41
       hypotheses, one mask) of an 8.184 Msps signal strobed every 13
       cycles (the search does not depend on the strobe cadence, and
       ``+real_rate`` restores it), ``SRCH_CYCLES`` against the target and
       against the cycles seen by the testbench, and the record
     - search-time target, design-review row 12
     - passes
   * - ``load``
     - 48 host channels in hold mode with 1 ms integration and five taps at
       32.736 Msps, ``LANE_BUSY`` over 600,000 cycles, no overrun flag,
       status bit or interrupt, every channel active
     - full-load target, design-review row 13
     - passes
   * - ``dma_err``
     - 15 coarse-only records from a 64-point search, five epoch records,
       an error response on the second epoch record, backpressure. The
       measurement ring halts at index 1 with its interrupt while all
       acquisition records are written and match the model. After a restart
       the held records are written at their own indices and match the
       epoch numbers and latched samples
     - design-review rows 9 and R5
     - passes
   * - ``cancel``
     - a shadow write and a stop refused while a commit is pending, a
       release of a host channel with a commit pending, a commit written
       right after a stop command, and a commit that applies at a dump
       boundary (``CH_COMMIT_AT`` and the commit interrupt)
     - design-review row R3
     - passes, with two known issues. The cancellation itself is not
       reached, see `Known issues`_
   * - ``stop_restart``
     - four hold-mode channels stopped 20 to 300 samples after the end of a
       block that holds a dump boundary, so the dump is in flight, then
       restarted. No overrun, every channel active, and one epoch whose
       records match the NCO arithmetic of the ``itz_trk`` unit document
       exactly (lock and C/N0 fields not checked)
     - design-review row 2
     - passes
   * - ``late``
     - 15 candidates with fine acquisition enabled (T = 20 ms, N_B = 1) and
       the fine start 10,000 samples after the end of the snapshot samples. Eight
       channels are claimed, the other seven candidates are retired late with records
       that match the model, the fine-error interrupt is raised, and every
       candidate gets exactly one record. The eight processed records are
       checked for identity, channel and reference sample only, because no
       model of the fine-mode dumps exists at the top level
     - design-review row 4
     - passes
   * - ``repeat``
     - ``late`` twice in one simulation, the second time with a different
       APB polling interval and 40 % AXI backpressure. All records of
       the two runs must be identical, including the eight processed ones
     - design-review row 5 (timing independence only, not the comparison
       with the model)
     - fails, reported as a known issue
   * - ``obs_boc16k_width``
     - BOC(1,1) signal on a 4,092-chip memory code with a 25-chip secondary
       code, Doppler, Doppler rate, code Doppler, data, noise and a second
       C/A satellite, 8.184 Msps input resampled to 4.096 Msps, search of
       N = 16,384, K = 2, five hypotheses half a bin apart, four pieces of
       equal width (two per main lobe). Every candidate that leaves the
       queue (all 320 bits) and every coarse-only record against the model
     - BOC filter-bank search, equal width
     - passes, with the known reads of the RAM checker
   * - ``obs_boc16k_power``
     - as ``obs_boc16k_width`` with four pieces of equal BOC(1,1) power,
       edges computed by ``gen_obs.py`` from the BOC(1,1) spectrum
     - BOC filter-bank search, equal power
     - passes, with the known reads of the RAM checker
   * - ``obs_boc_two``
     - as ``obs_boc16k_power`` with one piece per main lobe and K = 1
     - two pieces
     - passes, with the known reads of the RAM checker
   * - ``obs_boc_ssb_hi``, ``obs_boc_ssb_lo``, ``obs_boc_dsb``
     - BOC(1,1) on a 1,023-chip memory code at 2.048 Msps, N = 2,048,
       K = 4, two pieces around bin 0. The upper sideband is shifted to
       baseband by ``RS_SB_FREQ`` (+1.023 MHz) and searched in mode 1 with
       ``SB_ROT`` 0, the lower one is searched in mode 2 with ``SB_ROT``
       1,023, and the dual-sideband case uses mode 3 with ``SB_ROT`` 1,023.
       At 2.048 Msps both sideband centres alias to within two bins of the
       Nyquist frequency, so these cases check the arithmetic and the job
       order, not the sensitivity
     - BPSK-like single and dual sideband
     - passes, with the known reads of the RAM checker
   * - ``obs_ca_r32``, ``obs_boc_r8``, ``obs_boc_r32``
     - C/A (code from ``CODE_GEN``, 3-bit input) at 32.736 Msps, and
       BOC(1,1) on a 1,023-chip memory code at 8.184 and 32.736 Msps
       resampled to 4.096 Msps (N = 4,096, K = 4)
     - input-rate extremes
     - passes, with the known reads of the RAM checker
   * - ``obs_reset``
     - reset while a search of 41 hypotheses runs, four channels track in
       hold mode and epoch records are outstanding behind 97 % B
       backpressure, at a random phase against the strobes. In the first
       cycle after reset an APB read, a strobe and an epoch tick. Reset
       values of every status register, the channel registers that were
       written before the reset, then epoch records from index 0 and a
       search with id 1
     - reset of the interface specification
     - passes, with the known reads of the RAM checker
   * - ``obs_irq``
     - every interrupt source that the ports can raise, each raised by its
       own cause, read masked, enabled (``irq`` and ``IRQ_STATUS``) and
       cleared. For sources 14 and 2 a clear written in the cycle of a new
       event, swept over 16 relative timings after the two latencies were
       measured on ``irq``
     - interrupt sources and the clear rule
     - passes for sources 0 to 9, 11, 12, 14 and 15 (see `Causes that the
       ports cannot produce`_)
   * - ``obs_overrun``
     - strobes 1 to 11 cycles apart (error raised, sample counted) and 12
       apart (no error). Channels 1 and 47 started at a sample older than
       the sample ring, so they are in overrun at dispatch, channel 2 started
       in the future as a control. Flags, ``CH_STATUS``, interrupt, the
       clear of one flag, and a restart
     - overrun flags
     - passes
   * - ``obs_time_mark``
     - a mark raised during a reset and held after it, then 24 marks at
       random points of a cycle with strobes 12 to 40 cycles apart, the last
       with a low gap shorter than one cycle. Records (number, sample index,
       cycle offset) against the strobes seen at the port
     - time marks
     - passes. The mark that rises during the reset takes number 0 and
       has no record, because the ring is off after reset. The
       specification does not say whether such a rise is a mark, so the
       test accepts a first number of 0 or 1
   * - ``obs_agc``
     - AGC histograms at 2, 3 and 4 input bits with windows of 2^8
       samples, strobe gaps of 1 to 40 cycles, a full-scale window, a width
       change that discards a partial window, one window of 2^20 samples
       strobed every cycle, and a reset in the middle of a window with a
       read of ``AGC_CFG`` in the first cycle after it. Ports on every
       ``agc_valid`` and the registers against a model written from the
       interface specification in the testbench
     - AGC statistics
     - prints ``KNOWN``, because ``AGC_CFG`` answers with ``pslverr``. The
       rest of the test has not run against a design

The terrestrial build runs ``regs`` and ``acq_r8``. Both pass. ``obs_boc_r8``
and ``obs_reset`` are listed for it as well.

Every top-level test also runs the read-before-write checker
(``dv/sva/itz_ram_rbw_sva.sv``), bound to every ``itz_ram_1rw`` and
``itz_ram_1r1w`` instance. It fails a test on a read of an entry that was not
written since the last reset. Instances whose reads are known issues print
``KNOWN`` once and do not fail (section `Known issues`_).

Causes that the ports cannot produce
------------------------------------

- A channel overrun from lanes that fall behind. At 48 channels and strobes
  every 12 cycles the lanes stay below their budget, and the dump FIFO that
  could hold a lane is drained by the loop engine, which the ports cannot
  stall. ``obs_overrun`` uses a start sample older than the ring instead.
- Interrupt sources 10 (navigation ring halted) and 13 (navigation symbol
  dropped) need navigation records, which need symbol synchronization on a
  tracked signal for longer than the test time. Source 17 needs the same.
- Source 16 needs the AGC, which this design does not contain yet.

Measured figures
----------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
     - Command
   * - ``search_cycles``, target search
     - at most 2,000,000
     - 1,476,548
     - ``scripts/run_tests.sh top:search_time``
   * - ``search_cycles``, target search at 8.184 Msps strobe cadence
     - at most 2,000,000
     - 1,476,547
     - ``build/top/obj/Vtb_itz_gnss +test=search_time +real_rate`` run in a
       directory filled by ``dv/tb/top/gen_vectors.py <dir> search_time``
   * - ``search_cycles``, 4 blocks (``acq_r8``, ``acq_r32``)
     - none
     - 592,772 and 592,970
     - ``scripts/run_tests.sh top:acq_r8 top:acq_r32``
   * - ``lane_occupancy``, 48 channels at 32.736 Msps
     - no overrun (occupancy is for information)
     - 45.8 %, no overrun
     - ``scripts/run_tests.sh top:load``
   * - ``search_cycles``, BOC(1,1), N = 16,384, K = 2, five hypotheses,
       four pieces (``obs_boc16k_width``, ``obs_boc16k_power``)
     - none
     - 1,468,436 and 1,468,430
     - ``scripts/run_tests.sh top:obs_boc16k_width top:obs_boc16k_power``
   * - CPU time of ``acq_r8`` with the read-before-write checker and the
       ``obs_`` tests built in, against the testbench without them
     - at most 20 % more
     - 250 s against 120 s (108 % more, target missed). A first version
       of the checker, with only the search variants built in, took
       136.5 s against 132.5 s (3 %). The generated simulator of the slow
       build evaluates 139 triggers of the form ``obs_req_done >= ticket``
       on every edge, one per inlined wait of the tests' APB server. The
       server now waits on an event instead, which leaves 31 active-region
       triggers against 27 without the tests (169 before). The run time of
       that build has not been measured
     - ``time scripts/run_tests.sh top:acq_r8`` in two builds run side by
       side, CPU time from Verilator's report
   * - records of the ``late`` test
     - 7 late and 8 processed, one per candidate
     - 7 and 8
     - ``scripts/run_tests.sh top:late``

A top-level test simulates about 17,000 cycles per CPU second.
On the shared machine (load average near 18) the acquisition tests took
670 to 730 s of wall time each, above the 5-minute aim.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - APB access in the first cycle after reset
     - ``regs``
   * - reset with an APB access in its access phase
     - ``regs``
   * - reset with AXI bursts addressed and their responses outstanding
     - ``regs``
   * - epoch tick during reset
     - ``regs``
   * - strobes 12 cycles apart
     - ``acq_r32``, ``load``
   * - strobes closer than 12 cycles
     - ``regs``
   * - AXI backpressure on AW, W and B
     - ``acq_r8``, ``acq_r32``, ``dma_err``
   * - error response with later records of the ring held
     - ``dma_err``
   * - records of one ring written while another is halted
     - ``dma_err``
   * - candidate queue holding 15 candidates
     - ``dma_err``, ``late``
   * - candidate retired late
     - ``late``
   * - commit refused while pending
     - ``cancel``
   * - stop with a dump in flight
     - ``stop_restart``
   * - all 48 channels active
     - ``load``

Not covered yet
---------------

These items of the test plan have no top-level test yet:

- ``fine``: handover records of processed candidates compared bit for bit
  with the model, and the same run with different APB timing (design-review
  row 5). It needs the fine-mode dumps of the real signal from a tracking
  model at the top level.
- ``track``: closed-loop tracking to PLL lock, measurement records against
  the generator truth, and navigation symbols. The loop coefficient
  registers have no unit document to program them from.
- A commit of the integration length alone on a locked channel
  (design-review row 1), which needs ``track``.
- The search time with fine acquisition running (design-review row 11).
  The fine stage sends FFT jobs only after T + 2 N_B - 1 dumps, so the two
  overlap only after about 20 ms of samples, which is too long for the test
  time.
- Full rings (navigation wait, acquisition hold) and ring index wrap.

Known issues
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Issue
   * - ``acq_r8``, ``acq_r32``, ``search_time``, ``dma_err``
     - Coarse-only records follow the ``itz_facq`` unit document (channel 63,
       the fine start sample in word 1, the propagated code phase in word 2)
       and match the model. The interface specification gives channel 0,
       the snapshot tag sample, and ``n1`` with log2 N. The two documents
       disagree, so the test prints ``KNOWN``.
   * - ``cancel``
     - ``OWN_RELEASE`` of a host channel with a commit pending frees the
       owner but leaves the channel running with the commit pending
       (``CH_STATUS`` 0xE4), and no commit interrupt is raised. The
       specification lists release as a stop reason that cancels the
       commit. A free channel that still runs can also be claimed by fine
       acquisition.
   * - ``cancel``
     - A commit written right after a stop command is refused with
       ``pslverr``. The specification lists no such refusal. With this and
       the release behaviour above, no host action reaches a stop with a
       commit pending, so the cancellation of design-review row R3 is not
       exercised at the top level.
   * - ``repeat``
     - The seven late records are identical in the two runs, but all eight
       processed records differ (bit edge, code phase, residual statistic,
       Doppler and rate), with the same samples and registers and only the
       APB polling interval and the AXI backpressure changed. The second
       run also starts after a reset from RAM contents that the first run
       left, so either timing or a RAM read before its write changes the
       fine result. Design-review row 5 is not met.
   * - every top-level test
     - The read-before-write checker flags reads of entries that were not
       written since reset in the coarse accumulator banks
       (``u_cacq.u_accum``) and staging table (``u_cacq.u_stage.u_table``),
       the code and secondary-code RAMs (``u_code.u_code_ram``,
       ``u_code.u_mask_ram``), the loop engine's handover RAM
       (``u_loop.u_handover_ram``), the symbol-sync state and mask RAMs
       (``u_sync.u_state_ram``, ``u_sync.u_mask_ram``), the tracking update
       mailbox (``u_trk.u_mailbox_ram``) and the channel shadow and
       commit-time RAMs of the host (``u_host.u_chan.u_shadow``,
       ``u_host.u_chan.u_commit_at``). The specification lists none of these
       reads as guarded, so each instance prints ``KNOWN`` once.
