Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and reported only faults they
could show. A second reading of the plan added cases R1 to R5, and a review
of the landed RTL and of its known issues added cases C1 to C32. The fine
path of 4,092-chip codes on quarter-period dumps was reviewed before it was
built, from the specification and the change, and that review added C34 to
C38 (C33 is not used). The time-shared schedule of ``itz_facq`` was reviewed
from its unit document before it was built, which added S1 to S7, and the
derivation of the Doppler noise of the carrier loop from its closed-loop
transfer added C39. A review of the landed RTL, its checkers and its
constraints added C40 to C45, and a model probe of the secondary-code
search added C46. Each row gives
the failing case, its severity, the fix now in the design, and the test or run
that covers it. A row whose test does not exist yet or does not pass is marked
open, and stands in the known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At a handover boundary the NCO was set by the handover, a loop update
       and a host commit in no stated order, and the loop integrators were not
       loaded, so the FLL added the coarse error again. A commit of a new
       integration length also rewrote the code phase and broke lock.
     - critical
     - ``itz_loop`` is the only source of channel changes and merges stop,
       host commit, handover and loop output in that order into one update per
       dump. A handover loads the loop state. Commits carry a field mask.
     - ``loop`` unit test (stop, commit, handover and dump on one channel, commit plus handover on one dump), ``top:track_commit_len`` in ``make test-long`` and its CI twin ``top:track_commit_len_short`` (a commit of the integration length alone on a locked channel keeps lock and takes effect at a code-period end, with 20 and 4 code periods) and ``top:track_commit_race``. Open: the top-level handover tests check the frequency after the switch (``top:e2e_ho_edge`` in ``make test-long`` and ``top:e2e_ho_before`` in CI) but not the first closed-loop values against the model.
   * - 2
     - A channel stopped or reassigned with a dump in flight never received
       the update that the dispatch interlock waits for, so it never ran again
       and went into overrun.
     - critical
     - Every dump is answered by exactly one update, a null one when stale.
       Stop and mode change bump the generation at the next block boundary.
     - ``trk`` unit test (``control``: stop and restart with a dump in the FIFO and with an update outstanding), ``top:stop_restart``, ``top:track_stop`` and ``top:track_reassign`` (dumps in the FIFO and in the loop engine at the stop, restarted channels equal to a fresh closed-loop model), and the scheduler proof ``dv/formal/trk`` with the interlock
   * - 3
     - Handover values extrapolated to a boundary the lane had already passed
       were applied one boundary late.
     - major
     - Every update applies at the boundary after the dump that produced it,
       and handover values are extrapolated to exactly that boundary.
     - ``loop`` unit test (handover values extrapolated to the boundary, compared with the model, and ``switch``), ``top:e2e_ho_edge`` in ``make test-long`` (a handover 306 samples after a dump, frequency exact after the switch) and its CI twin ``top:e2e_ho_before`` (a handover taken one strobe before the block that ends the channel's next fine dump, 339 cycles before the loop engine takes that dump in the CI run of ``7de87a4``, frequency exact after the switch).
   * - 4
     - Candidates queued behind eight busy fine slots started 0.5 s after the
       snapshot with the coarse Doppler, and the residual aliased by 1 kHz.
     - major
     - Each search carries a fine start sample. A candidate starts at the
       first code epoch at or after it, or is retired with a late record.
     - ``facq`` unit test (11 candidates, late records, one record each), ``top:late`` in ``make test-long`` and its CI twin ``top:e2e_repeat_fast`` (the checks of ``top:late`` on the same vectors, and the eight processed records against the model)
   * - 5
     - Fine results depended on when a slot and a channel became free, so no
       model could match two runs of the same samples.
     - major
     - Start sample from the search command, carried in the record.
     - ``top:repeat`` in ``make test-long`` (records identical in both runs), and its CI twins ``top:e2e_repeat_fast`` and ``top:e2e_repeat_slow`` (all 8 processed records equal to the model under either host timing).
   * - 6
     - The channel pool register had two writers, so a read-modify-write by
       firmware raced a claim or a return.
     - major
     - One owner state per channel in ``itz_host``, changed by set and clear
       writes and by an atomic claim and a tag-checked return. The host write
       wins a same-cycle meeting.
     - ``host`` unit test (claim and owner write in one cycle, stale return)
   * - 7
     - Coarse planes added magnitudes, so the chi-square threshold sat far
       from the statistic and cost about 3 dB.
     - major
     - Squared magnitude, exponent-aligned accumulation, plane width and
       exponent fixed in the interface specification.
     - ``make models`` and ``make models-full`` (``detection.py``, ``false_alarm.py``)
   * - 8
     - With T = 500 ms, N_B = 20 and b0 = 19 the R(n) slot held too few dumps,
       so late bit edges had fewer blocks.
     - major
     - Collect T + 2 N_B - 1 dumps (see R1), 540 entries per slot and tap.
     - ``facq`` unit test (b0 = 0 and 19 at N_B = 20)
   * - 9
     - An error response on an early record halted the ring while later
       records were already written, and a restart overwrote them.
     - major
     - Records stay in the ring's replay buffer until their B response. An
       error halts the ring with the failed and later records held, and a
       restart writes them again.
     - ``host`` unit test (error in the middle of outstanding records, restart) and ``top:dma_err``
   * - 10
     - The reference's per-block 64-point rate FFT has 781 Hz/s bins at
       N_B = 20, which leaves about 1 rad of ramp per bit block.
     - critical
     - Rate transform over N_B0 + 1 bins of 1000/N_B0 Hz/s spanning -500 to
       +500 Hz/s, computed directly, with the coherent residual stage deciding
       among the best cells.
     - ``facq`` unit test with ``+trials=200`` and ``dv/model/targets/fine_trials.py``
   * - 11
     - Strict alternation on the shared FFT made each search job wait behind
       a fine job.
     - major
     - Coarse search priority, a waiting fine job after at most four search
       jobs.
     - ``fft`` unit test (a fine job waits behind at most four search jobs) and ``top:e2e_search_fine`` (1,612,573 cycles with 22 fine jobs during the search).
   * - 12
     - Four single-port accumulator banks could not take four reads and four
       writes a cycle.
     - major
     - Eight single-port banks with a read-modify-write schedule that never
       meets on one bank.
     - ``cacq`` unit test (bank assertion, ``search_cycles``) and ``top:search_time``
   * - 13
     - A single-port sample ring left no cycle for the word write.
     - minor
     - The ring is built from 1R1W register-file banks.
     - ``top:load`` and the ``trk`` unit test (``fullload``)
   * - R1
     - At T = 20 ms and N_B = 20 the plan left each bit-edge hypothesis with
       T - N_B = 0 differential products.
     - major
     - Collect T + 2 N_B - 1 dumps, so every hypothesis has T products.
     - ``facq`` unit test (T = 20 ms with N_B = 20)
   * - R2
     - Sign selection fixes the bit signs only up to inversion of every second
       bit, which moves the residual peak by 25 Hz at N_B = 20.
     - major
     - The residual FFT runs with both data sequences and keeps the larger
       peak.
     - ``facq`` unit test with ``+trials=200`` (random data needs the second sequence in about half the trials). No directed case isolates it. At N_B = 1 the second sequence is not run (C8).
   * - R3
     - A stop or overrun left a host commit pending for ever, so the
       channel's registers refused every write.
     - major
     - A channel that stops discards its pending commit, clears the pending
       bit and reports the commit as cancelled.
     - ``loop`` unit test (commit cancelled by an overrun stop) and ``top:cancel``
   * - R4
     - Rate bins computed directly do not wrap, so +500 Hz/s was reported as
       -500 Hz/s.
     - major
     - A bin at +500 Hz/s, the two ends treated as different rates, and no
       wrap in neighbour selection.
     - ``facq`` unit test (rate at +500 and -500 Hz/s with the right sign)
   * - R5
     - An error on one ring filled the shared outstanding buffer and blocked
       the other two rings.
     - major
     - Each ring has its own four-entry replay buffer, and every B response
       releases its shared AXI slot.
     - ``host`` unit test (error in the middle of outstanding records, restart) and ``top:dma_err``
   * - C1
     - A stop from a channel's previous use that arrived after the channel was claimed again aborted the new fine candidate.
     - major
     - A fine slot takes stops and dumps of its channel only after the tracking unit's active bit for that channel has gone low and high again since the slot opened. A channel is started again only after its previous use has stopped.
     - ``facq`` unit test (``stale_stop``, and ``revoke_at_grant`` for a release between claim and fine start). ``stale_stop`` fails on the old design (the second candidate is aborted).
   * - C2
     - A failed fine candidate waited for the loop engine's stop before it returned its channel, so it would hang if that stop never came.
     - major
     - The channel is returned right after the candidate's record, checked by the owner tag.
     - ``facq`` unit test (``fail_loop_busy``), which fails on the old design (channel not returned within 5,000 cycles).
   * - C3
     - The handover switch boundary was predicted as the dump sample plus one integration, which can be one sample off.
     - major
     - Each dump carries the 64-bit code fraction, and the loop engine picks the switch sample exactly from it without a divide.
     - ``loop`` unit test (``switch``, on a block edge and one sample after one), which fails on the old design (wrong carrier frequency at the switch).
   * - C4
     - All five taps used the prompt's secondary-code chip, so taps within two chips of a period edge correlated with the wrong chip.
     - major
     - Each tap used the secondary chip of the code period its own chip lies in. Since C40 the correlator applies no secondary chip, so no tap can take a wrong one.
     - ``trk`` unit test (``secedge``, C/A and 4,092-chip BOC codes whose signal carries a 25-chip secondary code, widest spacing).
   * - C5
     - RAMs were read at never-written addresses (coarse accumulator and staging table, code RAM, loop commit and handover words, symbol-sync state and mask), and silicon powers up with random contents.
     - major
     - Empty code slots and unwritten secondary rows read as zero, loop request words are taken only under their pending flag, symbol-sync reads are gated by reset flags. The coarse accumulator and staging reads are shown harmless in the ``itz_cacq`` document.
     - ``code`` unit test (reads before the first load) and ``loop`` unit test (``guard``), both failing on the old design. The tracking update mailbox is read only under its pending flag, and the host shadow and ``CH_COMMIT_AT`` reads are replaced by zero under reset flags. Each unit document lists its remaining reads in a "Reads before the first write" table, and the read-before-write checker bound in every top-level test takes its exception list from those tables (``scripts/gen_ram_rbw_list.py``) and fails on any other read. ``top:track_lock_r8`` flags the mailbox read on the old design.
   * - C6
     - The lanes carried 115 bits of NCO state per dump that no unit used, under lint waivers.
     - minor
     - The fields are replaced by the 64-bit code fraction that C3 uses, and the waivers are removed.
     - ``make lint`` (the old design with the waivers removed fails with five UNUSEDSIGNAL warnings) and the ``trk`` unit test, which compares the fraction of every dump.
   * - C7
     - Symbol sync never rechecked a declared bit edge or secondary-code lock.
     - major
     - Counting continues after sync. A loss is declared by the rule in the ``itz_sync`` document, reported in ``CH_STATUS`` bits 11 to 13 and interrupt source 17, and the channel resynchronizes.
     - ``sync`` unit test (bit edge moved while tracking, secondary code slipped by seven chips), which fails on the old design (no symbols on the new edge).
   * - C8
     - Fine detection at N_B = 1 lost 1.3 to 1.6 dB at T = 500 ms, because block floating-point rounding chose between two equal peaks of the second data sequence.
     - major
     - At N_B = 1 only the first data sequence is evaluated, in the model and the RTL, and the rate statistic is formed from the whole coherent sum.
     - ``facq`` unit test (``nb_1_alias``), which fails on the old design (both candidates 500 Hz off), and the fine points of ``dv/model/targets/detection.py``.
   * - C9
     - Four files were well past 600 lines of logic.
     - minor
     - ``itz_facq.v``, ``itz_facq_engine.v``, ``itz_loop_engine.v`` and ``itz_host.v`` are split along their natural boundaries.
     - No behaviour change. The unit suites of ``facq``, ``loop`` and ``host`` pass unchanged.
   * - C10
     - The rate-of-rate term of the high-dynamic carrier NCO had no effect, because each update set the rate from the third integrator again.
     - major
     - A fourth integrator estimates the jerk, and the jerk is carried forward into the rate.
     - ``loop`` unit test (``jerk``, 500 Hz/s and 100 Hz/s^2, the high-dynamic rms phase error must be below half the terrestrial one), which fails on the old design (5.73 degrees in both builds).
   * - C11
     - Fine acquisition placed the start code phase correctly only for 2.048 Msps C/A candidates, because the candidate record carried neither the resampled rate nor the code length.
     - major
     - The candidate record carries the code increment, code length, BOC flag, sideband mode and offset. A candidate that cannot be handed over is retired with status 5 in its one record.
     - ``facq`` unit test (``ca_4096``, ``boc_4096``, ``not_handed_over``) and ``cacq`` unit test, each failing on the old design. 4,092-chip codes are handed over since row C13.
   * - C12
     - A BOC(1,1) channel handed over with the largest code error of its coarse cell could lock on a side peak.
     - major
     - Narrow early-late discriminator with bump-jumping on the very-early and very-late taps, specified in the ``itz_loop`` document.
     - ``loop`` unit test (``boc``, starts at plus and minus 0.125 and 0.5625 chip and through a fine handover), which fails on the old design (stays on the side peak).
   * - C13
     - Fine acquisition retired every 4,092-chip BOC(1,1) memory-code candidate with status 5, because its stages took 1 ms dumps only.
     - major
     - Fine mode of a 4,092-chip code dumps every 1,023 chips, so its R(n) runs through the stages of a C/A code with NB = 4, the symbol edge taken from the code phase and per-symbol sign decisions, and a handover switches to 4 ms track dumps at a code epoch, as written in the ``itz_facq``, ``itz_trk`` and ``itz_loop`` documents. The first fix counted the record in 4 ms code periods, which left the fine NCO without a rate over 4 ms dumps and lost a Doppler change of more than about 100 Hz.
     - ``facq`` unit test (``boc_4092``, ``boc_4092_data``, ``boc_4092_36``, ``boc_target_200``, ``boc_rate_limits``, ``boc_t_20``, ``boc_t_100``, ``boc_terrestrial``), ``trk`` unit test (``quarter``), ``loop`` unit test (``boc_handover``) and the top-level BOC cases of ``dv/tb/top/gen_boc.py``. The first fix failed the old design with status 5 on every candidate.
   * - C14
     - A fine start selected loop coefficient set 0 for every handover, so one configuration could not hand over BOC(1,1) and C/A channels at once.
     - major
     - A handover moves the channel to the set named in its current set for C/A slots or for BOC slots. The set carries the code period, which the C/N0 estimate divides out, and a BOC handover sends no bit edge.
     - ``loop`` unit test (``boc_handover``), which fails on the old design (no BOC spacing loaded), ``loop:boc4``, ``top:track_boc_lock`` in ``make test-long`` and its CI twin ``top:track_boc_lock_short``.
   * - C15
     - A ``CH_CTRL`` write waited up to 143 cycles while the loop engine ran a job of that channel, against the 16-cycle bound for forwarded accesses.
     - major
     - The loop engine takes an update or stop for the channel in its engine at once and applies it when the engine leaves the channel, and the host ends the APB write once the command is staged.
     - ``loop`` unit test (``busy``) and ``host`` unit test (command stall), both failing on the old design, ``top:track_stop`` and ``top:track_commit_race``.
   * - C16
     - The mode field of a measurement record was read when the record was built, not at S_e.
     - minor
     - The lane writes its mode into the epoch latch at S_e, and ``itz_meas`` takes it from there.
     - ``meas`` unit test, which fails on the old design (mode 0, expected 2), ``top:e2e_ho_edge`` in ``make test-long`` and ``top:e2e_ho_before`` in CI (mode 1 before and 2 after the switch).
   * - C17
     - ``itz_trk_corr`` carried a lint-sink wire for unused chip-step bits.
     - minor
     - The chip steps are taken from the tap positions, and the sink is removed.
     - ``trk`` unit test unchanged, and an exhaustive comparison of the old and new step formula over all 8,388,608 inputs.
   * - C18
     - ``OWN_RELEASE`` of a channel that fine acquisition had handed over freed the owner but left the channel running, because only host channels were stopped and the revoke found no fine slot. Its partial symbol group was never closed, and the host could not stop the channel.
     - major
     - A release stops every running host or fine channel, as ``OWN_RELEASE`` specifies.
     - ``host`` unit test (release of a running fine channel), which fails on the old design (no stop command), and the navigation checks of ``top:e2e_ca`` in ``make test-long`` and of its CI twin ``top:e2e_ca_short``.
   * - C19
     - The top-level closed-loop model started a track channel with ``CH_CODE_FREQ``, while the loop engine sends the carrier-aided code frequency, so a record could read 1 unit of 2^-32 chip off.
     - minor
     - The model takes a start's code terms from ``loop_model.start``, which keeps the host value in hold mode only, and ``itz_loop.rst`` states the rule.
     - ``loop`` unit test (``start_code``), which fails on the old model, and ``top:track_lock_r8`` (``make test-long``), ``top:track_lock_r8_short`` and ``top:track_lock_r32`` with no code difference (the old model was 1 unit off at channel 30 at 30 ms in ``top:track_lock_r8`` and at channel 24 at 11.5 ms in the former 12 ms run of ``top:track_lock_r32``).
   * - C20
     - After a mode change the boundary dump is answered null, so the second integration in the new mode runs without a loop correction.
     - minor
     - Intended, so no design change. The boundary dump was integrated in the old mode, and a correction from it would repeat one that the change already made. The reason is given in ``itz_trk.rst`` and ``itz_loop.rst``.
     - ``loop`` unit test (``hold``, boundary dump answered null).
   * - C21
     - A handover from the early fine tap stepped the code phase half a chip forward and one from the late tap half a chip back, although the lane reads the early tap half a chip before the prompt (``x - s1``). A C/A channel whose early tap won started 0.88 chip off instead of 0.12 and lost the code (``top:boc_ca_r8``).
     - major
     - ``ho_code_step`` is -1/2 chip for the early tap and +1/2 chip for the late tap, in the RTL, the model and the ``itz_facq`` document.
     - ``facq`` unit test, which fails on the old design (``boc_4092_data`` candidate 2, late tap, step ``ff800000`` against ``00800000``), and ``top:boc_ca_r8`` in ``make test-long``, which tracks after the fix (PLL lock 13.1 ms after the collection, code error -0.056 chip against 0.127). Its CI twin ``top:boc_ca_r8_short`` hands the same signal over from the early tap (tap 0) with every handover record equal to the model and reaches track mode 1.1 ms after the collection, without lock or an epoch (``COVERAGE=1 scripts/run_tests.sh top:boc_ca_r8_short``).
   * - C22
     - At a 4 ms code period and 30 dB-Hz, fine acquisition was right in 71 of 100 trials, because each dump sign was decided from the product of two dumps and a wrong sign inverted the rest of the residual window.
     - major
     - Each dump sign is decided against a decaying sum (factor 1 - 2^-2) of the earlier decided dumps after rate and Doppler wipe-off, as written in the ``itz_facq`` document.
     - ``facq`` unit test (``boc_4092``, 98 of 100 with ``+boc_trials=100``), which fails on the old design (6 of 8 correct against a floor of 7, and 9 records or handovers differ from the model), and ``boc_4092_abort``.
   * - C23
     - The C/N0 estimate took its signal power from the prompt I sum, so it read 4 to 28 dB low until carrier lock and code lock waited for the carrier. Its logarithm also kept the leading one, which put the estimate 1.4 to 1.7 dB low when locked.
     - major
     - Moments estimate with the signal power ``sqrt(M2^2 - V)``, where ``V`` comes from the change of prompt power between successive dumps, in the log domain with a square root unit at the end of each window, and the logarithm fixed, as written in the ``itz_loop`` document.
     - ``loop`` unit test (``cn0`` group, 1 ms and 4 ms dumps at 30 to 50 dB-Hz with turning and locked carrier), which fails on the old design (19 of 32 windows outside the bound, 898 status words differ from the model).
   * - C24
     - The first accumulation job of a coarse plane shifted its zero cell by an amount taken from the plane exponent, which is not reset and not yet written, so a simulation from X (Icarus, gate level) made the whole first plane X.
     - minor
     - A first job gives its zero cell no shift.
     - ``scripts/gls.sh rtl-icarus 1``, which fails on the old design (hypothesis 0 staged as X, the record names hypothesis 1 against the model's hypothesis 0, ``SRCH_CYCLES`` 1,538 against 1,532), and the ``cacq`` unit test.
   * - C25
     - The finish step of the fine-acquisition multiplier negated the low 65 bits of a negative product in one cycle, a carry chain of about 1,900 ps that left ``itz_facq`` 215 ps of slack at WC, under the 235 ps kept for layout.
     - minor
     - Each low product bit is negated as it shifts in, flipped when a lower bit was set, and the finish negates only the high word in two 33-bit halves. A product still takes 132 cycles.
     - ``facq_mul`` testbench (every product against a signed multiply, constant latency) and the ``facq`` unit test, both cycle-exact; ``scripts/synth.sh itz_facq rtl/facq/facq.f "" itz_facq_after`` gives 413 ps.
   * - C26
     - In the full-size synthesis the symbol path of ``itz_sync`` (secondary chip index, chip select, wipe, 34-bit sum, shift and saturation in one cycle) arrived at ``push_value_reg`` after 2,377 ps, -93 ps of slack at WC in the terrestrial build.
     - major
     - The sequencer registers the wiped prompt in a state of its own before the sum, one more cycle per prompt.
     - ``sync`` unit test, which passes on the new design and fails with the wipe left out of the new register (channel 6 symbol -2974 against 18447); ``scripts/synth.sh itz_sync rtl/sync/sync.f "" itz_sync_wipe`` gives 924 ps on that endpoint. The full design has not been synthesized again.
   * - C27
     - A ring disabled while its source offered a record took that record in the cycle of the disable and then emptied its buffer, so the record was neither written nor counted in ``RING_STATUS[31:16]``, and a navigation or acquisition source saw it accepted.
     - minor
     - The ring stores no record in the cycle of the disable, and a measurement record dropped by a full ring in that cycle is added to the new drop count.
     - ``host`` unit test (16 disables while records arrive, records accepted against ``RING_WR`` plus the drop count), which fails on the old design (ring 0: 10 records accepted, 2 written and 7 dropped), and ``top:ring_full``, which passes with the fix.
   * - C28
     - ``SRCH_STATUS`` bits 1 to 3 and ``SNAP_STATUS[1]`` were cleared by every go, so a refused go lost the done flag of the last search, which the interface specification keeps until the next accepted search, and the valid flag of a snapshot that was kept. After an aborted search the ``aborted`` level of ``itz_cacq`` was still high in the cycle after the go and set bit 2 again, so ``SRCH_STATUS[2]`` read one through the next search and after it (a reading of the RTL).
     - major
     - The sticky bits are cleared in the first cycle of ``srch_busy`` or ``snap_busy``, when the search or capture starts and ``itz_cacq`` has dropped its ``aborted`` level.
     - ``host`` unit test (a refused go after an aborted search, then an accepted search that ends normally, and the same for a capture), which fails on the old design at the refused go (``SRCH_STATUS`` 0x00AB050C against 0x00AB050E). The check after the next search was not reached on the old design. ``top:regs`` and ``top:acq_r8`` pass with the change.
   * - C29
     - A code phase step that moved the code back across a code period end, which every -0.5 chip bump-jump and every negative host step applied at a boundary does, made the NCO cross that period end again a few samples later. The lane counted it a second time and ended a dump of 2 to 4 samples, which the loop engine took as a whole one, and the secondary index ran one period ahead of the code from then on.
     - major
     - A step that takes the chip below 0 sets the period counter to -1 and moves the secondary index back by one, so the repeated crossing ends no dump. The integration after a step of ``s`` chips holds ``int_len len - s`` chips, as written in ``itz_trk.rst`` and the interface specification.
     - ``trk`` unit test (``corr``: steps of -1.75, -0.5, +0.5 and -0.5 chip, on codes with secondary codes), which fails on the old design (channel 4 dumps at sample 10,248 against the model's 18,432, and the atomicity checker reports the write-back state), and ``top:track_code_step``, which fails on the old design (dumps of 2 and 4 samples after the steps on channels 11 and 38, records off the model from epoch 1 on channel 38 and from epoch 2 on channel 11) and passes with dumps of 8,186 and 8,188 samples and no slip or lock loss. The bounded proof ``dv/formal/trk_atomic`` passes with the new reference, and ``make synth-unit U=trk`` gives 293 ps at WC on the ``cmd_ready`` path, which the change does not touch.
   * - C30
     - The staging window read the table entry after the last hypothesis, which the search never wrote, and loaded it as the upper neighbour. The entry was marked absent and never decided anything, but the interface specification allows no read of an unwritten entry to reach a register, and in the ``itz_cacq`` netlist started from X it carried X into the neighbour, alignment and distance registers of that side.
     - minor
     - The table is read only below the hypothesis count, and the absent upper neighbour is loaded as zero.
     - ``itz_cacq_stage_sva`` (``a_table_read_written``), which fails the ``cacq`` unit test on the old design (case 0, at the first search), and the read-before-write checker of the top-level tests, which no longer lists the staging table (``top:search_time`` passes, 1,476,548 cycles). Found with ``GLS_WATCH_X=1 scripts/gls.sh units fe cacq`` on the netlist of the old design. The gate-level run of the netlist of the current RTL passes (``GLS_RESET_CYCLES=1 scripts/gls.sh units fe cacq``), but it was not run with ``GLS_WATCH_X=1``, so it does not show the change.
   * - C31
     - The channel measurement record took PLL lock, code lock and C/N0 from the loop status in the cycle it was built, after every lane had latched ``S_e``, while its code and carrier phase are latched at ``S_e``. A loop update that answered a dump ending in the sample block of ``S_e``, or any later one while the record port was held, reached the record. In ``top:track_lock_latch`` the record of channel 42 showed PLL lock at an epoch 221 samples after the dump that first set it, where the status at the tick had none.
     - minor
     - ``itz_meas`` copies PLL lock, code lock and C/N0 of all 48 channels into a 480-bit register in the cycle of the accepted tick and builds the records from the copy, as the interface specification now states. The cycle slip flag still covers updates up to the record build.
     - ``meas`` unit test (status moved between the tick and the first report in half the epochs), which fails on the old design at the first moved status (cycle 342, word 0 bits [31:16] 0x131B against 0x401D), and ``top:track_lock_latch``, which fails on the old design (epoch 0, channel 42 PLL lock 1 against 0 at the tick) passes on the new design with all 32 channel records equal to the model's status at the tick. It runs in ``make test-long``, and its CI twin ``top:track_lock_latch_short`` (six epochs of the same kind, at the first PLL lock and at the first C/N0 estimate) passes on the new design and has not been run on the old one. The bounded proof ``dv/formal/meas`` passes at depth 24 with the change.
   * - C32
     - A code phase step forward past the next code period end (a host step of nearly a whole period, for example chip field 1,022 and fraction 0.94 on a C/A code, applied where the code fraction is above 0.06 chip) wrapped the chip index without counting the period end it passed or moving the secondary index. A two-period integration after such a step held three periods, every later dump came one period late, and with a secondary code the index ran one period behind the code.
     - minor
     - Such a step restarts the period counter at 1 and advances the secondary index by one, the mirror of row C29, as written in ``itz_trk.rst`` and the interface specification.
     - ``trk`` unit test (``corr``: a step of +1,022.99 chip in a two-period integration with a 25-chip secondary code), which fails on the old design (the atomicity checker of lane 4 reports the write-back state at cycle 380,980, just after the step at sample 31,235, and with the checker of the old design the dump check fails with channel 6 dumping at sample 47,603 against the model's 39,419), and ``top:track_code_step_fwd``, which fails on the old design (channel 14 dumps at sample 80,529 against the model's 72,345, records off the model at epochs 2 and 3) and passes with the dump after the step 8,184 samples long and the 6 dumps of each channel at the samples of the model. The bounded proof ``dv/formal/trk_atomic`` passes at depth 15 with the new reference.
   * - C34
     - The symbol decisions of a 4,092-chip code took the one of eight Doppler steps 125 Hz apart that lay nearest the coarse Doppler moved on by the rate, so a coarse Doppler more than about 62.5 Hz off gave a wrong step, and the decisions and the record 125 or 250 Hz wrong. The requirements' trials with M_f = T step the coarse Doppler by 500 Hz, so the signal lies anywhere within 250 Hz (a double-precision model of the first design: 52 of 200 right at T = 500 ms).
     - critical
     - Each residual job forms the symbol energy of all eight steps and decides the signs with the first step of the largest energy, so the Doppler span of a long code is the 1,000 Hz of the residual transform, as for C/A (``itz_facq`` document, Symbol decisions).
     - ``facq`` unit test, ``boc_alias`` (Doppler at R(0) 90 and 160 Hz off the coarse value, truth checked), which fails on the first design with both Doppler values 125 Hz off (3,965.1 Hz against 4,089.9 Hz and -2,390.9 Hz against -2,265.8 Hz), and ``boc_target_200`` with the Doppler at R(0) within 250 Hz.
   * - C35
     - The record code phase of a winning early tap was half a chip ahead of the replica and that of a late tap half a chip behind, the opposite of the handover step (row C21), so the record and the loaded code phase differed by one chip (for example chip 3,069.5 against 3,068.5 at c0 = 3,069). The rule came from the C/A path.
     - major
     - Early tap: chip ``(c0 - 1) mod len`` with fraction 2^31. Late tap: chip ``c0`` with fraction 2^31. This applies to both code lengths and changes the C/A record whenever an outer tap wins.
     - ``facq`` unit test, ``boc_4092_data`` (late tap at a code error of -1/2 chip, record code phase checked against the truth) and ``ca_outer_tap`` (C/A code errors of -0.45 and +0.45 chip at 36 dB-Hz), which both fail on the first design on the record code phase against the truth. The first design records chip 3,068 and the new design chip 3,069 in ``boc_4092_data``, both with fraction 2^31.
   * - C36
     - With NB = 4 neither fine statistic of a 4,092-chip code follows the chi-square law: sign selection over T/4 blocks raises the noise-only rate statistic (300 of 300 noise-only trials passed the 12.18 threshold at T = 500 ms in a double-precision model) and the decided symbol signs make noise partly coherent in the residual transform.
     - major
     - None in the design. The thresholds of a long code must be set from noise-only runs of the bit-accurate model at the T in use (``itz_facq`` document, Known limits). Open.
     - Not covered: no noise-only run of a 4,092-chip code has been made. Listed in the known issues.
   * - C37
     - In the terrestrial build the record Doppler of a 4,092-chip code is the Doppler at the window centre (Dc = 0) while the record calls it the Doppler at R(0), and a rate of 400 Hz/s leaves about 22 Hz at the switch that no test budgets.
     - minor
     - The ``itz_facq`` document states that the terrestrial record Doppler is that at t_c and that a long code holds only while ``|alpha| T / 2`` stays well below 125 Hz. The terrestrial top-level cases use T = 20 ms.
     - Terrestrial runs of ``top:boc_rate_pos_long`` and ``top:boc_rate_neg_long`` (``make test-long``), which both pass: PLL lock 17.1 and 131.1 ms after the collection and both epochs inside the measurement bounds (at most 0.041 chip and 1.67 Hz), and ``top_terr:boc_rate_pos`` in CI.
   * - C38
     - The products of a 4,092-chip code span four dumps, so the rate main lobe is about 500 Hz/s wide at T = 500 ms, and the best rate bin lay three to eight bins from the truth in 4 of 200 trials of a double-precision model, outside the two bins either side that the residual stage evaluated.
     - major
     - The residual stage evaluates four bins either side for a long code (nine jobs of one polarity).
     - ``facq`` unit test, ``boc_rate_bins`` (138.2 Hz/s, best rate bin 4.2 bins off), which fails on the first design (rate 171.9 Hz/s, Doppler 248 Hz off).
   * - S1
     - ``FA_CFG`` is common to all slots, so C/A slots run at the register's ``NB`` and long-code slots at ``NB = 4``. At ``T = 20``, ``NB = 1`` and ``Nf = 1,024`` a C/A candidate in slot 0 (492,740 cycles) is freed first and its slot is full again after 8,925,000 cycles, while seven long-code candidates (1,409,996 cycles each) keep the engine busy about 945,000 cycles longer. The schedule checked each code alone and called eight long codes the worst mix.
     - major
     - None in the schedule, whose long-code time is mostly FFT waiting behind the coarse search. The ``itz_facq`` document states the rule for a mix, ``Tc + 7 max(Tc_C/A, Tc_long) <= 425,000 D``, and lists the 36 settings that miss it (``T`` from 20 to 23 ms, register ``NB`` 1 to 3, largest share 1.161) under Known limits. Open.
     - ``python3 dv/tb/facq/schedule.py`` sweeps the mixed rule and reports the 36 misses as KNOWN lines. No simulation of such a mix has been run, and no top-level case loads one.
   * - S2
     - The schedule withdrew a requested but ungranted fine job with ``fft_job_abort``, which ``itz_fft`` ignores while it serves the coarse search, and the FFT handshake does not allow ``fft_job_valid`` to drop before ``fft_job_ready``. The job would be granted after the aborted record was queued, and the FFT would wait for input from nobody or take the next candidate's input.
     - critical
     - A requested job keeps ``fft_job_valid`` until ``fft_job_ready`` after a cancel, and the granted job is then ended with one ``fft_job_abort`` and ``fft_done`` (``itz_facq`` document, Release and abort). The present RTL already behaves so: ``itz_facq_resid`` samples the cancel only after the grant.
     - ``facq`` unit test, ``revoke_fft_wait`` and ``stop_fft_wait`` (host release and stop of a fine job that has waited 100 cycles behind a search job on client ``a``). In both the job is granted 114,872 cycles after the cancel and ends with exactly one ``fft_job_abort`` and ``fft_done`` 20 cycles after the grant. The aborted record follows, the two other candidates match the model and every search job delivers its whole output. The bound assertions ``job_hold`` (``fft_job_valid`` and its fields held until ``fft_job_ready``) and ``abort_after_grant`` (no ``fft_job_abort`` while ``fft_job_valid`` is high) hold in every ``facq`` case (``scripts/run_tests.sh facq`` passes). ``abort_processing`` covers the stop of a granted job.
   * - S3
     - An abort decided in the cycle of ``fft_job_ready`` was sent while ``itz_fft`` was still idle and was ignored, and an abort in the cycle of the job's ``done`` was ignored too. Waiting for a ``done`` after either abort would hang the engine and keep the slot.
     - critical
     - A job counts as granted in the cycle of ``fft_job_valid`` and ``fft_job_ready``, and the abort is decided only after it. The engine latches ``fft_done`` of its job whenever it comes, so a ``done`` before or in the cycle of the abort ends the wait (Release and abort). ``itz_facq_resid`` already latches ``done`` (``done_seen_reg``) and decides the abort only in the states after the grant.
     - ``facq`` unit test, ``abort_at_grant`` (eight stops and eight host releases, each set from 4 cycles before the grant of a fine job that waits behind search jobs to 3 cycles after it, offsets measured at the ports), each ending with exactly one ``fft_job_abort`` for that job, ``fft_done`` 20 cycles after the grant, exactly one aborted record and the FFT serving the next fine job, within a case watchdog of 10,000,000 cycles. ``abort_at_done`` (eight stops from one cycle before the first job's ``fft_done`` to six after it, so that ``fft_job_abort`` meets an idle FFT in five of them), ``abort_processing`` and ``boc_4092_abort`` cover the end of a job.
   * - S4
     - The residual input streams in the FFT's input order, where lane ``l`` of beat ``n`` holds sample ``n + l Nf/4``, but the schedule formed ``psi`` with one recursion in sample order. At ``T = 20``, ``NB = 1`` and ``Nf = 64`` beat 0 needs ``x(0)`` and ``x(16)``, which one recursion cannot give without a reorder buffer.
     - major
     - Four lane recursions, each started by shifts and adds from ``q_k (L-1)^2`` and ``P = q_k (1 - L)`` (``itz_facq`` document, Passes). The present RTL forms ``q_k v^2`` with a multiplier for each sample and is not affected.
     - ``python3 dv/tb/facq/schedule.py`` checks the four recursions against ``q_k v^2`` modulo 2^35 for 39,680 samples over every ``Nf`` from 64 to 1,024 (all equal). No RTL of the recursions exists yet.
   * - S5
     - A pass handed over while the full handover queue holds its record meets a host release of the channel. The document did not say whether the candidate then ends with the pass record, an aborted record, or both.
     - major
     - The ``itz_facq`` document (Aborts) states the behaviour of the RTL: ``ho_*`` is sent first and the record then waits for the queue. From one cycle before ``ho_valid`` rises a release no longer changes the candidate, its record keeps the result and a revoked channel is not returned.
     - ``facq`` unit test, ``release_at_handover``, which holds the record queue at 8 entries while the host releases the channel of a passing candidate from 3 cycles before ``ho_valid`` to 3 cycles after it. From 1 cycle before on, the pass record and the handover match the model and the channel is not returned. At 2 and 3 cycles before, the candidate ends with an aborted record and no handover. Every candidate has exactly one record. The top-level case with a disabled acquisition ring has not been written.
   * - S6
     - A release of a full slot in the cycle in which the idle engine took it set the slot to done with an aborted record while the engine started on it. The finalizer queued the aborted record and freed the slot, and when the engine ended its cancelled run it set the slot to done again, so the candidate got a second aborted record. By reading the RTL, a stopped channel would also be returned twice, and a new candidate opened in that slot in the meantime would be marked done early.
     - major
     - The engine takes no slot that a revoke or stop hits in the same cycle, so it starts on the next full slot or none, and the slot logic alone closes the released slot (``itz_facq`` document, Aborts).
     - ``facq`` unit test, ``revoke_at_pick`` (host release in the cycle in which the slot first reads full and the idle engine takes it), which fails on the old design with two records for candidate 0 and passes with the fix.
   * - S7
     - The abort latency was given twice with different bounds, "in the cycle after the cancel" in Processing and "at its next step" in Aborts.
     - minor
     - The Aborts section refers to Release and abort, which gives the bound once: no item and no slot-buffer read after the cycle that follows the cancel. The present RTL samples the cancel between passes only, which the known issues list.
     - Open: the assertion on the time from cancel to the last slot-buffer read belongs to the time-shared engine, which has not been built.
   * - C39
     - The Doppler bound took the FLL noise as independent of the PLL noise and left out the update delay of two integrations, so for the BOC(1,1) set (25 Hz PLL, 10 Hz FLL, 4 ms) it gave ``s_f`` = 0.82 Hz and a bound of 4.154 Hz at 48 dB-Hz, where the loop as built has 1.21 Hz. It also gave no start rule after a fine handover, whose carrier phase error of up to a quarter cycle still moves the Doppler field by 2.6 Hz 60 ms after the switch, where the BOC end-to-end epochs lay. ``top_terr:boc_mem_r32`` (4.515 Hz) and ``top:boc_rate_neg_long`` (4.166 Hz) exceeded that bound.
     - major
     - The specification gives ``s_f = G s_d`` with the Doppler noise gain ``G`` of the linearized closed loop (135.2 Hz per cycle for the BOC set, so ``s_f`` = 1.21 Hz and a bound of 6.09 Hz at 48 dB-Hz), and a settling time after a fine handover from which the bounds apply. The BOC generator places the epochs after it (112 to 120 ms after the collection in the high-dynamic build, 224 to 244 ms in the terrestrial build) and rejects earlier ones. The loop is unchanged.
     - ``python3 dv/tb/loop/doppler_noise.py`` (``G`` from the register values and from the spectrum of the transfer), ``python3 dv/tb/loop/loop_jitter.py`` (the loop model reads 1.209 Hz at 48 dB-Hz and 1.527 Hz at 46 dB-Hz and -450 Hz/s, against 1.208 and 1.522 Hz derived), ``python3 dv/tb/top/loop_trials.py boc_rate_neg_long --seeds 400`` (no seed above 6.09 Hz at the new epochs, root mean square 1.41 and 1.43 Hz) and ``--fresh 24`` (closed-loop replays of the bit-accurate lane and loop models on fresh noise: none above 6.09 Hz, root mean square 1.48 and 1.18 Hz). ``gen_boc.py`` rejects the former epochs of all eight BOC end-to-end builds (run with those epochs). ``top:boc_rate_neg_long``, ``top_terr:boc_rate_neg_long`` and ``top:boc_mem_r8`` (``make test-long``) pass on the new epochs with at most 0.488, 0.476 and 1.208 Hz against 6.092 Hz. ``top_terr:boc_mem_r32`` (-0.767 and -1.495 Hz), ``top_terr:boc_mem_r8`` and both ``boc_rate_pos_long`` builds pass on the new epochs as well, on the design with the replica of C40 (``make test-long`` cases run singly), and so does ``top:boc_mem_r32`` (0.927 and 2.324 Hz, 0.033 and 0.032 chip, on the tree before the round search of C46, which changes only secondary-code sync).
   * - C40
     - The replica sign included the slot's secondary chip at the channel's own secondary index. On a signal that carries its secondary code the prompts then held the data alone (index aligned) or the product of two shifts of the code (any other index, and always after a fine handover, where the index starts at 0), and ``itz_sync``, which searches the prompt signs for a shift of the mask, never locked or locked with wrong symbols.
     - major
     - The replica is the code chip times the subcarrier chip. The prompts carry the signal's secondary chips, ``itz_sync`` finds their phase and removes them, and the channel's secondary index only counts code periods.
     - ``trk`` unit test (``corr``, fails on the old design at channel 1), ``top:sec_host_aligned``, ``top:sec_host_offset`` (both builds) and ``top+points:sec_boc3``, which fail on the old design (no lock, late lock or symbols off the signal's code), ``top_terr:sec_boc3`` and ``top:sec_boc25_long`` in ``make test-long``.
   * - C41
     - ``itz_meas`` set its in-flight flag on every raw ``fe_strobe``, also while the front end was disabled, so the first time mark after an enable read index 1 for sample 0, and an epoch tick before the count's first step took ``S_e`` one too high.
     - minor
     - Only strobes that the front end accepts set the flag or enter the time mark history, and a disable clears the flag.
     - ``top:obs_mark_enable``, which fails on the old design (index 1 in all eight trials).
   * - C42
     - ``SYNC_CFG`` and loop coefficient registers 0 to 2 of every set read back undefined bits written as one.
     - minor
     - The read-back mask keeps 0x1FFC0F7F of ``SYNC_CFG`` and 0x3FFFFFFF of those coefficient registers.
     - ``top:regs`` and ``top_terr:regs`` (the global RW registers, the ring base and read index registers and ``CODE_SLOT`` written with all ones), which fail on the old design (13 registers).
   * - C43
     - The measurement checker required ``MEAS_STATUS[1]`` after every dropped tick, but a tick dropped in the cycle in which the epoch record is loaded is carried by that record (bit 8), and the load clears the sticky flag, as the interface specifies.
     - minor
     - ``a_drop_sticky`` accepts a drop carried by the record loaded in that cycle.
     - ``top:obs_drop_load`` (second tick 1 to 16 cycles after the first), which stops on the old checker at a gap of 4 cycles.
   * - C44
     - An abort of a coarse search dropped ``fft_job_valid`` before the grant, against the hold rule of the FFT checker, and four documents gave three different rules for withdrawing a request.
     - minor
     - No FFT client withdraws a request. An aborting search keeps offering its job, takes the grant and ends the job with one ``fft_job_abort``. The internal interfaces state the rule once.
     - ``cacq`` unit test (``abort_offer``, an abort while the engine serves a fine job, runs the previous job or ends it), which stops on the old design at ``a_a_job_hold``.
   * - C45
     - Both sides of a path between two laid-out units took a minimum port delay of 5 % of the period, so neither layout buffered it. A flip-flop of ``itz_meas`` through one AND gate into ``itz_trk`` times at -14.1 ps of hold slack at BC when stitched, while each unit check passed.
     - major
     - The receiving unit carries the whole hold margin: its inputs may change 27 ps after the clock (the fastest clock-to-Q of a driver at BC), and an output must only hold for those 27 ps.
     - ``syn/hold_budget`` (OpenSTA on the example path: sending unit +0.1 ps, receiving unit -20.1 ps before repair) and the layouts under the new delays (``make pnr``, ``doc/units/timing.rst``, Layout results). Open for the paths of the units and sub-modules that have no passing layout under these delays (known issues).
   * - C46
     - The secondary-code search compared the last S prompt signs with one shifted mask per prompt. A window across a change of the data bit can equal the mask read from a wrong index (mask 0x03: the signal's indices 4, 0, 1, 2, 3 across a change read 0, 0, 0, 1, 1, the code from index 2), so a channel locked two indices off and delivered symbols of wrong size and sign (192 of 1,280 noise-free start phases and data patterns in the sync model), and the true index failed on its own window across a change.
     - major
     - Each prompt tests only the index under which the last S prompts are one whole secondary period, where the data cannot change. The tests run in rounds of S, and a round with exactly one hit locks. Noise-free signs never lock a wrong index, and the first lock comes on prompt 2S - 1.
     - ``sync`` unit test (``secondary_data``: data changes in the search at every phase, masks of 2, 5 and 25 chips, losses and new locks), which fails on the old design with 22,473 mismatches, and ``top:sec_host_data`` (random data from the start, five channels at random secondary offsets, also run in the terrestrial build), which fails on the old design with every channel locked off index 0 and no symbol carrying its data.
