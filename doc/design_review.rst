Design review
=============

The architecture was reviewed before design work by readers who had only the requirements and the plan. Each finding below is a case that was worked through and shown to fail. The fix column gives the change made to the design, or the reason for none, and the last column names the test or run that covers the case. A row whose test does not exist yet says so. Cases DR-13 to DR-16 came from a second reading of the plan and DR-17 to DR-19 from the fault-injection campaign at the top level. DR-20 to DR-30 were found while the checks were made leaner and the control state of every unit was gone through one upset at a time. DR-31 to DR-38 came from a review of the changed architecture manual by a reader who had only the requirements and that manual, DR-39 and DR-40 from a reading of the fault campaign and of the write path, DR-41 to DR-48 from a review of the changed manuals by a reader who had only the requirements and the manuals, DR-49 from a reading of the output path, DR-50 to DR-60 from a review of the changed manuals on the output-path checks by a reader who had only the requirements and the manuals, DR-61 and DR-62 from the fault campaign without its skip, DR-63 from the stuck-at campaign of one requantization lane, and DR-64 to DR-66 from a reading of the write path and its upset tests.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A weight byte in the store flips at rest, w[5][7], and channel 5 is nonzero at one pixel only. The array and the row checker read the same wrong weight and the filter was built from the bus, so a single column syndrome appears and the wrong value is written as good data.
     - serious
     - Every weight row read for the shadow load is summed again and compared with both stored filter copies. A mismatch sets the tile's checker-fault flag.
     - top-level tests ``fault_dr1_n8`` and ``fault_dr1_n32``
   * - DR-2
     - An activation register inside the array flips in a row whose only nonzero weight is one output channel. The checksum column sees the same wrong value, so only one row syndrome appears and the tile is written as good data.
     - serious
     - The activations leaving the checksum column are summed over all rows for each pass and compared with the feeder's pass total of its input sums.
     - ``fault_dr2_n8``, ``fault_dr2_n32``
   * - DR-3
     - With P above 32, a tile of the next k-group takes the free bank and waits for weights that load only after the current k-group is released, while the current k-group's last tile needs a retry. The retry waits forever.
     - serious
     - Tiles are issued only for a resident k-group, a pending retry takes the next free bank first, and release and layer end count tiles written.
     - ``fault_dr3_n8`` (P = 45)
   * - DR-4
     - The last tile of a k-group is retried after the next k-group has started. A weight loader that follows its own order feeds the retry the wrong slots.
     - serious
     - The feeder names the slot of every pass in its handshake with the weight loader, and the row checker takes the slot from the pass's input-sum record.
     - ``fault_dr4_n8``
   * - DR-5
     - One upset in a filter copy of a resident slot, or in a filter builder while the slot arrives, fails every tile that uses the slot, and the retry fails too.
     - serious
     - Builder transients are filtered by comparing the two builders as each beat arrives and summing the beat again on a mismatch. An upset at rest in the filter store is found at every use and ends the layer as uncorrectable with nothing written silently. Slots are not fetched again during a layer, because a fetch would race with the other bank's tile of the same k-group.
     - ``fault_dr5_n8`` (builder glitch and filter-store upset)
   * - DR-6
     - The mandated checks are estimated at 10 to 13 % of the cells at N = 32, above the 8 % budget.
     - serious
     - Every check is sized exactly and sits in its own module so that synthesis counts it. The share is measured and, if above 8 %, listed as a missed target. No mandated check is removed.
     - ``make synth``: 12.2 % at N = 32 after the second attempt at leaner checks, a missed target listed in the README with its breakdown
   * - DR-7
     - C = 48 after a layer with K = 48 leaves stale bytes in channels 16 to 31 of plane 1. Input sums taken from the scratchpad word instead of the driven bytes make every row syndrome fire.
     - serious
     - The input sum of a row is the sum of the bytes driven into that row after padding and channel zeroing.
     - ``top_conv3x3_n8``, ``top_cases_n8`` and ``top_random_wide_n8_s*`` (stale bytes in unused input channels)
   * - DR-8
     - Waiting for the whole shadow load before a pass makes every short pass about 68 cycles long.
     - minor
     - A pass starts once shadow row 0 is written, and rows are written one per cycle ahead of the swap.
     - ``top_util_3x3s2_n32`` and ``top_util_1x1_n32``
   * - DR-9
     - A 512-cycle drain does not hide behind tiles of two passes, and the short last tile of a k-group cannot cover the next drain.
     - minor
     - The performance budget counts drains as hidden only behind tiles of three or more passes and counts the k-group boundary.
     - ``top_util_3x3s1_n32``, ``top_util_3x3s2_n32`` and ``top_util_1x1_n32``
   * - DR-10
     - The stride-2 target depends on memory latency, and fails near 200 cycles of read latency.
     - minor
     - Targets are measured with the testbench memory at a fixed 100-cycle latency and no backpressure.
     - the utilization tests, whose memory has a fixed latency of 100 cycles
   * - DR-11
     - A full stuck-at campaign on the 8 × 8 build does not fit the CI time.
     - minor
     - CI runs a fixed sample, and the full fault list runs under its own make target. Both figures are reported.
     - ``make faultsim`` (a fixed sample of 20,000 faults) and ``make faultsim-sample`` in CI (384 faults)
   * - DR-12
     - A reset of the engine while the interconnect still owes it data or responses hangs the fabric or delivers stale responses after reset.
     - minor
     - The interface specification requires the port to be reset with the engine, or software to abort and wait for idle before reset.
     - ``top_reset_n8``, ``top_reset_n32`` and ``fault_reset_n8`` (reset during a retry with writes outstanding)
   * - DR-13
     - Bit 7 of the sideband pixel index flips before lane 0 in pass 5. Data and checksum lanes move together to the wrong entry, every column still matches its checksum and every row sum is unchanged, so all syndromes are zero and the wrong values are written as clean.
     - serious
     - After the checksum lane the sideband is compared with an expected value generated independently from a per-pass record. A mismatch sets the tile's checker-fault flag.
     - ``fault_dr13_n8``, ``fault_dr13_n32``
   * - DR-14
     - The final value of a lane is written to the bank and fed to the syndromes in parallel. A write that is corrupted, or a word that flips in the bank before the drain, is never seen by the checks, and the wrong value is written as clean.
     - serious
     - The output stage re-checks the column identity of every pixel it reads from the bank. From the first pixel that fails, nothing more of the tile reaches the write buffer, and the tile is retried like one with a CHECKER verdict, or ends the layer as uncorrectable on its second attempt. A COL_CHECK verdict repairs the checksum lane's word of its pixel first, so that every tile that leaves its bank satisfies the identity exactly.
     - ``fault_dr14_n8``, ``fault_dr14_n32``
   * - DR-15
     - K = 33 leaves one live channel in the second k-group. The pass-first flag into array row 7 is lost, so the whole row, checksum cell included, keeps the previous pass's weights. Column syndromes stay zero and one row syndrome appears, so the wrong data is written as "row-check fault, data good".
     - serious
     - Every checksum-column cell keeps the pass tag of its weight, and the tag is compared with the pass tag travelling with the data. A mismatch sets the checker-fault flag.
     - ``fault_dr15_n8``, ``fault_dr15_n32``, ``fault_tag_layer_n8``, ``fault_tag_layer_n32``
   * - DR-16
     - With P = 1 and two full tiles back to back, the row reference of tile 0 is folded into the syndrome row registers after the low lanes already hold tile 1's values, so both fault-free tiles flag.
     - serious
     - The row checker accumulates the reference over the whole tile and hands it over once. Each lane captures its row sum into a snapshot at the tile's last pixel, and a tile's last pass is started only when the snapshot of the previous tile will be free in time.
     - ``fault_dr16_n8``, ``fault_dr16_n32``
   * - DR-17
     - The tile-last flag of the last pixel of a tile's last pass is lost in the array's sideband. The accumulator never closes the tile, so no verdict comes and the layer hangs.
     - serious
     - The array sends the end of every tile from its independent pass record. The accumulator closes the tile on it and flags the tile when its own end disagrees.
     - ``fault_side_last_n8``
   * - DR-18
     - A pass-first or valid flag is lost once. The exit-sum check pairs the exit sums of later passes with the wrong input sums, so every later tile fails and the layer ends as uncorrectable.
     - serious
     - The exit sums are segmented by the pass record, not by the travelling flags.
     - ``fault_side_first_exit_n8``, ``fault_side_valid_n8``, ``fault_side_first_n8``
   * - DR-19
     - The bank bit of a pixel flips in the first pass of a tile. Its values are added into the other bank, whose tile has passed its checks and is being drained, and a wrong value is written.
     - serious
     - A value whose bank disagrees with the pass record is not presented to the accumulator, and the record's bank is flagged.
     - ``fault_side_bank_early_n8``, ``fault_side_bank_early_n32``
   * - DR-20
     - The tile-last bit of the array's pass record flips while the tile's last pass is in flight. The array never sends the tile's end, the accumulator never closes the tile, and the layer waits for the tile bound. A flip of the record's bank bit sends the pass's values towards the other bank's owner.
     - serious
     - Every record entry and every position of the record's delay line carries a parity bit, and each pixel carries the index of its own entry. A part of the record that fails its parity where it is read is replaced by the travelling sideband, which the same upset cannot have changed, and a sideband fault of the travelling bank is reported. The tile is retried.
     - ``hang_record_n8`` and ``hang_record_n32`` (one flip per layer of every record field at random passes)
   * - DR-21
     - A byte flips in the feeder's skew registers. The array, its checksum column and the row sums all take the same wrong byte, so every syndrome is zero and the wrong value is written as clean.
     - serious
     - The pass total for the exit check is summed from the driven word before the skew, so the total of the bytes leaving the array differs from it.
     - ``upset_skew_n8`` and ``upset_skew_n32`` (one bit of a skew byte at a valid pixel, flipped again on the retry in every fourth layer)
   * - DR-22
     - The array reports a checker fault for bank 0 after the verdict of bank 0's tile has been decided as CLEAN but before the command processor takes it. The flag is cleared with the take, the verdict stays CLEAN and the tile is written as good data.
     - serious
     - The verdict is presented only in a cycle in which the command processor is ready, and its kind and syndrome take in every report of the bank up to and including that cycle, so such a tile gets the verdict CHECKER. A report after the take belongs to the bank's next tile.
     - ``fault_late_wgt_n8``, ``fault_late_wgt_n32``, ``fault_late_side_n8``, ``fault_late_side_n32`` (reports from three cycles before the verdict up to its take), ``acc_verdict`` and the proof ``acc_vrd``, whose checker faults may come in any cycle
   * - DR-23
     - Under abort, one upset sets the last-pass record of a bank that holds no tile. No end record will come for it, so the accumulator never reports idle and the abort never ends.
     - serious
     - Under abort the accumulator drops the records of both banks once no array value is in its lanes and no end record is arriving, and it reports idle within N + 9 cycles of the array's last output.
     - ``acc_abort_n8`` and ``acc_abort_n32`` (one upset of each control register before and after the abort rises)
   * - DR-24
     - A control event is lost inside the engine, for example the tile end of one bank, and no verdict ever comes. The layer waits with STATUS.BUSY high until software resets the block, and ``fault_o`` never rises.
     - serious
     - The command processor keeps the tile bound from the last pixel of each tile to its verdict and the stall bound over cycles without progress. A passed bound logs a TIMEOUT entry and ends the layer as uncorrectable through the clean abort.
     - ``hang_tile_n8``, ``hang_tile_n32``, ``hang_stall_n8``, ``hang_stall_n32``, ``hang_slow_n8`` and ``hang_slow_n32`` (no bound passed under slow memory), the bound checker and the formal job ``cmd_sched`` (properties ``bound_*``)
   * - DR-25
     - The written-tile count of a k-group flips. A count that has passed the k-group's tile count never matches it again, so the k-group is never released and the layer waits forever. A count that is one ahead releases the k-group one tile early, and for the last k-group the scheduler reports the layer done while a tile is still in flight, so that only the units' idle reports stand between the layer and an OK end.
     - serious
     - The layer is done only when every tile has been issued and the bank table, the drain records and the retry records are empty, and a k-group is released only after all of its tiles have been issued. The upset then stops the layer, and the stall bound ends it as uncorrectable.
     - formal job ``cmd_sched`` (helpers on the tile count of each k-group) and ``sim_cmd_sched`` (``layer_done``). No top-level test plants this upset yet.
   * - DR-26
     - The pending-retry count flips from 0 to 1 after the retry's k-group has been released. The stale retry record goes out as a job, the tile is computed with the weights of the k-group now in those slots, every check passes because the checksums follow the same weights, and wrong data is written at the old tile's place.
     - serious
     - A retry job is issued only while its k-group is resident. The retry count, the pointers and the head flag of the retry records also carry parity, so the flip itself ends the layer as uncorrectable with a record-check entry.
     - formal job ``cmd_sched`` (``retry_progress`` with the residency helpers), ``upset_retry_n8`` and ``upset_retry_n32`` (flips of the count and the head flag while a retry is pending, and of the count from 0 to 1 after the retry's k-group is released)
   * - DR-27
     - A bit of the row checker's count of reads in flight flips. The count never returns to zero, the checker never reports idle, and the clean abort that the progress bounds start never ends.
     - serious
     - The checker's idle depends only on its pass and result flags, which the abort clears in its first cycle. Reads still in the weight loader's pipeline are covered by the loader's idle. Both units carry assertions that they are idle within ``ABORT_IDLE_MAX`` cycles of the abort.
     - the assertions in every top-level test, among them ``top_abort_n8``
   * - DR-28
     - A bit of the weight loader's commit row, request address, landing write pointer or landing half select flips during a load. The rows land in the wrong place, or a stale landing entry is committed, and each gets a filter entry built from what was stored. The array, the checksum column and the row checker all use the same wrong weights, every syndrome is zero, and wrong output is written as clean.
     - serious
     - The request address and the commit position are each compared with the end of the load taken from the command, and the landing and builder counts are kept two ways. A disagreement keeps the load from reporting done, so the layer ends through the stall bound.
     - ``upset_wgt_n8``, ``upset_wgt_n32`` and ``upset_wgt_req_n8`` (flips of the commit position, commit slot, landing pointers, request address and count, k-group and offset)
   * - DR-29
     - The weight loader's done register flips while a load runs. The command processor marks the k-group resident, and passes read slots that still hold an earlier k-group's weights with their own filter entries, so nothing is flagged.
     - serious
     - Done is given only for an open load command and only from the idle state, and the load state leaves idle only while a command is open.
     - ``upset_done_n8`` and ``upset_done_n32`` (the done register flipped as a load starts, while it runs, during its done pulse, between loads and after the last load)
   * - DR-30
     - Read error beats stream back to back for longer than 64 cycles while a write error waits at the head of the DMA's response queue. A read error takes the report port in every cycle, so the write error never leaves, the queue fills and BREADY stays low for as long as the read errors last (87 cycles in one top-level run).
     - minor
     - A write error that has waited 32 cycles takes the report port, and the read error of that cycle is not reported. A read error was reported before it, and the command processor keeps only the first report.
     - ``dma_n8``, ``dma_n32`` (BREADY bound in the error-collision scenario), ``top_cov_err_coll_n8``, proof ``dma_wr`` (``err_wait``)
   * - DR-31
     - N = 32, 3×3, C = 64 (P = 18), K = 128. While k-group 1 loads into slots 32 to 49 and k-group 0 runs from slots 0 to 17, bit 5 of the commit slot flips at slot 33. Rows and both filter copies land in slots 1, 2 and on, the read-time row check, the checksum column and the row checker all see consistent weights, and k-group 0's tiles are written wrong with CLEAN verdicts. The position check only held back the load's done, and the next load's done was then counted for the failed k-group, which ran on slots never written.
     - serious
     - A commit whose slot lies outside the load's own slots writes neither store. Every position-check disagreement is reported as a checker fault of both banks and the loader holds its ready low until the layer aborts. The position check keeps its own copy of the command's first slot and k-group, and a weight read goes to the DMA only when it lies, with its whole length, inside the load's part of the blob. The layer ends UNCORRECTABLE, because slots are not fetched again.
     - ``upset_wgt_n8``, ``upset_wgt_n32``, ``upset_wgt_req_n8``, ``upset_burst_n8``
   * - DR-32
     - An upset of the feeder's bank, pass-first, tile-first or tile-last flag is copied into the array's own record. Pass 5 of tile t + 1 is added into bank 0 while tile t is drained, and the whole pass keeps the column identity. A tile-first flag on pass 4 gives a CLEAN tile that misses passes 0 to 3, because the row checker clears its lanes at the same pass.
     - serious
     - The array checks each pass against its own count under parity: a first pass only when no tile is open and only into a bank that the command processor lists as fed, the first pass's bank on every later pass, and the last pass exactly at pass P. A failing pass is dropped at the array output and reported as a sideband fault of both banks, and values leave the array only for a fed bank. The feeder's sequencer clears its start-pulse wait under abort. The command processor keeps a tile bound only for a bank that it holds as being fed, so a flipped bank flag cannot arm the bound of a tile that has had its verdict, and a TIMEOUT entry never names a written tile.
     - ``upset_feed_n8``, ``upset_feed_n8_s2`` and ``upset_feed_n32``, which also check that a refused verdict is logged as the CHECKER entry of syndrome bit 5 and that a TIMEOUT entry names an open tile
   * - DR-33
     - A CLEAN verdict for bank 0 has its bank bit flipped while the tile in bank 1 is at pass 9 of 18. Bank 1 is drained, and its partial sums, which satisfy the column identity, are written.
     - serious
     - The command processor takes a verdict only for a bank whose tile bound is armed, which was armed first, and which its bank table holds as fed with good parity. Every bank state carries parity and a drain starts only from the state that waits for it. Any other verdict ends the layer UNCORRECTABLE with a CHECKER entry, syndrome bit 5.
     - ``upset_cmd_n8``, ``upset_cmd_n32`` (verdict bank, bank state), proof ``cmd_sched`` (``no_check_fault``)
   * - DR-34
     - KG = 1 and T = 13. Bit 3 of the loop nest's tile index flips after tile 4 is issued, so tile 12 comes next, every tile counts as issued and the layer ends OK with tiles 5 to 11 never written. An upset of a tile's origin writes one place twice and leaves another empty.
     - serious
     - The loop nest is kept twice and compared in every cycle, the written counts per k-group are kept twice, and each bank's tile record, its second-attempt and non-clean flags included, carries parity from issue and is checked at the verdict and before the drain. A mismatch ends the layer UNCORRECTABLE with a CHECKER entry, syndrome bit 5.
     - ``upset_cmd_n8``, ``upset_cmd_n32`` (nest tile, bank origin, second-attempt and non-clean flags), ``upset_retry_n8``, ``upset_retry_n32`` (second-attempt flag of a retry), proof ``cmd_sched`` (``layer_ok``)
   * - DR-35
     - A layer of one-pixel tiles with P = 64 (a 1×1 kernel on a 1×1 output with C = 2,048). If the row checker falls one cycle behind per pass, the last reference can arrive about 42 cycles after the last accumulation and the verdict can pass 48 cycles.
     - minor
     - None in the design. The verdict latency of every tile of every top-level test is now measured (the monitor had timed no tile before), one-pixel outputs with P up to 64 are drawn by ``random_wide``, and the worst latency seen is 22 cycles.
     - every top-level test, among them ``top_random_wide_n8_s1`` to ``_s3`` and ``top_random_wide_n32``
   * - DR-36
     - The pipeline constants that the budgets rest on (``LAST_OVERLAP_MIN``, ``PASS_MIN_PERIOD``, ``ABORT_IDLE_MAX`` and others) were not given, so the budgets could not be recomputed. With the 48-cycle hold of a waiting verdict, the snapshot of a tile's lane 0 needs a last-pass overlap of 99 cycles at N = 32, and ``LAST_OVERLAP_MIN`` is N + 64 = 96.
     - minor
     - The constants are listed in the architecture manual. None needed for the overlap, because the case cannot occur. The verdict whose hold delays the row read of tile t is that of tile t − 1, and the feeder starts the last pass of tile t + 1 only after ``acc_act_syn_done`` has counted that verdict, two cycles after its take at the earliest. A held verdict of tile t itself has finished its row read. The overlap needed is therefore set by the column end and the row reference of tile t alone, about N + 27 cycles, and N + 64 is kept. The accumulator's checker flags a snapshot written before the previous tile's row read has ended (``a_snapshot_free``).
     - ``fault_overlap_n8`` (a verdict held by a drain fault while the next last pass waits for it), ``fault_overlap_n32`` (a last pass of exactly N + 64 pixels over an awaited verdict, its lane 0 snapshot written 61 cycles after the read of the one before). ``fault_overlap_n32`` is a known issue, because its drain fault does not yet land in the cycle of a verdict
   * - DR-37
     - An INT8 write request for pixels 0 to 15 is presented while the DMA has 8 writes outstanding, and then pixel 20 fails the drain re-check. "The tile's remaining requests are dropped" contradicts the rule that a presented request is held until it is taken.
     - minor
     - The manual now says that a request whose beats all passed is presented and completes, and that only requests holding a failing or later pixel are dropped.
     - ``fault_dr14_n8``, ``fault_dr14_n32`` and the output stage's checker (``a_wr_buffered``)
   * - DR-38
     - A second failure of a tile, or a passed bound, in the same cycle as an error response or CTRL.ABORT: the interface specification gave no layer code for it.
     - minor
     - The requests-that-meet table of the interface specification gives the outcome: UNCORRECTABLE with ``fault_o``, and a later cause is ignored once the layer aborts.
     - ``upset_meet_abort_n8``, ``upset_meet_abort_n32`` and ``upset_meet_bus_n8`` (a passed tile bound one cycle before, in the same cycle as and one cycle after CTRL.ABORT or a write error). No test makes a second failure of a tile meet either cause, and the write error is not made to meet at N = 32
   * - DR-39
     - Two corrupted data accumulators in one tile that share a lane, a pixel, or whose values cancel in their shared row or column (e2 = −e1), or that come from MAC outputs of different passes. The fault campaign drew pairs only at different lanes and pixels, so a pair that would be corrected was never tried.
     - serious
     - None needed in the design: two corrupted values always leave at least two nonzero syndromes in one direction and give UNCORR. Two hits on one accumulator are one corrupted value and are corrected.
     - ``fault_pairs_n8``, ``fault_pairs_n32`` (same lane, same pixel, cancelling pairs and pairs in different passes, at the cell product, the cell sum and the accumulator)
   * - DR-40
     - The output stage and the DMA write side each buffered 32 beats of data and strobes, about 37,000 cells each at N = 32, for one write path.
     - minor
     - One buffer is kept, in the output stage. A request goes to the DMA only when all its beats are buffered and have passed the drain re-check, and the DMA pulls each beat as it sends it, so WVALID still never waits on the engine.
     - ``dma_n8``, ``dma_n32``, the proofs ``dma_wr`` and ``dma_wr_order`` (bounded to 9 cycles), and every top-level test that writes
   * - DR-41
     - The validated layer configuration sat in plain registers from validation to the end of the layer. With N = 32, a 3×3 kernel and C = K = 64 (P = 18, two k-groups), bit 14 of WGT_BASE flips while k-group 0 runs. K-group 1 is fetched from the wrong address, the weight position check forms its range from the same WGT_BASE, the filter builders sum the wrong bytes consistently, every syndrome is zero, and every tile of k-group 1 is written CLEAN with wrong weights. Any other field does the same. In the same reading, a weight blob that ends exactly at 2^32 gave the last k-group an end address of 0 in 32 bits, so the position check held back every request of that load.
     - serious
     - Every configuration field is written with a parity bit for its group (12 bits in all), and the layer number that LAYER_STATUS and the error log report has one more. They are checked one cycle behind in every cycle while the layer runs. A failure is a record check of the command processor and ends the layer UNCORRECTABLE with ``fault_o`` and one CHECKER entry with syndrome bit 5. The position check holds the end address in 33 bits.
     - ``upset_cfg_n8``, ``upset_cfg_n32`` (one bit of each of the 29 configuration fields, of the parity and of the reported layer number flipped in its own layer while a tile of k-group 0 is fed). No test runs a weight blob that ends at 2^32
   * - DR-42
     - The clients' bound and position checks act before the DMA. A bit flipped in a queued read or write address or length, or in the second address that the DMA forms for a 4 KiB split, sends a wrong burst that every later check accepts, so a whole k-group can be written CLEAN and wrong.
     - serious
     - A parity bit follows every request from the DMA's client port through its queues and split logic (for reads it also covers ARID), the parity of each split part is derived from that of the request, and the address and length are checked as they enter the address register and in every cycle after. A burst that fails on entry is never presented. One that fails after it is presented completes on the bus, because AXI does not allow a request to be withdrawn. In both cases the layer ends UNCORRECTABLE with ``fault_o`` and a record-check entry, so a write to a wrong address is never silent.
     - ``upset_dma_n8``, ``upset_dma_n32`` (held read address and length, the split's second address, an unissued write address, and the AR and AW address registers in the first cycle of a burst the slave takes), the proofs ``dma_rd`` and ``dma_wr``
   * - DR-43
     - The feeder's report that a tile's last pixel was presented (``act_cmd_tile_fed``) is lost, or its bank bit flips, while the sideband, the array's record and the data are sound. The tile bound of its bank is not armed, so the tile's verdict, CLEAN or CHECKER, is refused and the layer ends UNCORRECTABLE after the first failure instead of a retry.
     - minor
     - The array's tile end, which the array takes from its own record of the pass, arms a tile bound that the feeder's report has left unarmed, so a lost or misdirected report delays the start of the bound by 2N + 3 cycles and the verdict is taken as usual. Neither source arms the bound of the newer of two tiles being fed while the older one has not ended, so a report that names the newer tile's bank arms nothing. The verdict acceptance takes the order of two armed tiles from the order of their issue instead of the order in which their bounds were armed.
     - ``upset_report_n8``, ``upset_report_n32`` (a lost or misdirected report, alone or with a failing fault in the same attempt), ``upset_feed_n8``, ``upset_feed_n8_s2``, ``upset_feed_n32``
   * - DR-44
     - A bit of the second copy of the array's pass-sequence check (its count of passes left) flips in mid-tile. The copies then disagree at the tile's last pass, and if the second copy does not realign it keeps disagreeing through the next tile and the retry of the first, so one upset fails the same tile twice.
     - minor
     - The second copy sits in a module of its own (``mnt_array_seq``) and closes on any pass where the copies differ, so it opens again at the next first pass. A pass on which the copies differ is reported as a sideband fault of the bank that the pass carries at the array input, which is also the bank its dropped pixels are charged to. It was first reported for both banks. The other bank's flag then failed the tile in that bank or, when that tile's verdict had already been taken, the next tile fed there, which after a layer's last tile is the flipped tile's own retry. An upset of the second copy's count therefore fails the open tile alone, and its retry is clean.
     - ``upset_seq_n8``, ``upset_seq_n32``
   * - DR-45
     - The bank bit of a pixel flips in the array's sideband line after the head check and before the check point. The check point reports a sideband fault of the right bank, but the checksum lane, which takes its bank and pixel from the check point, adds the pixel's checksum into the other bank, which may hold a tile that is being drained, and that tile then fails its drain re-check.
     - minor
     - The checksum lane takes its bank from the pass record while the record is sound and from the travelling sideband otherwise, which is the bank to which the check point charges the fault. The flip then fails only the pixel's own tile, which gets a CHECKER verdict and is retried, and the tile in the other bank is not touched. The checksum lane's pixel index and flags still come from the check point, so a stuck pixel bit of the first accumulator lane still fails the drain re-check.
     - ``upset_mid_n8``, ``upset_mid_n32``, and the fault campaign's bank sites, which every campaign entry now draws
   * - DR-46
     - The drain bank select of the checksum word was kept apart from the data lanes' select only by a reset that the other lacked, and synthesis may legally merge two registers that hold the same value. A merged select would return another bank's consistent words.
     - minor
     - Both selects are reset, and every synthesis script keeps equal registers apart, which also protects the other copies of the check logic. The fault-simulation netlist of the accumulator holds both registers.
     - ``fault_hold_bank_n8``, ``fault_hold_bank_n32``, ``make faultsim``
   * - DR-47
     - An error response is acted on two cycles after its handshake. A passed bound, a second failure or a record check one or two cycles after the handshake, an error on a layer's last response and the rise of STATUS.ABORTING had no stated outcome.
     - minor
     - The interface specification gives when each cause is acted on, their order in a tie, the outcomes by handshake cycle, that a layer never ends before a received error is acted on, and when ABORTING rises.
     - ``meet_bus_check_n8``, ``meet_last_err_n8``, ``meet_last_err_n32``, ``upset_meet_bus_n8``. A second failing verdict against an error response is not tested
   * - DR-48
     - A record check that fails while a clean abort is under way, a pass record whose parity holds but whose two sequence copies differ (described both as replaced by the travelling flags and as dropped), and a weight blob that ends at 2^32 had no rule or a conflicting one.
     - minor
     - Records are not checked while a layer aborts or between layers. A record that is not sound never lets a value through, and the travelling sideband stands in for tile ends, for the bank a fault is charged to and for the checksum lane's bank and pass-first flag. The weight loader's position check computes the end of a load one bit wider, so a blob that ends at 2^32 is read whole.
     - ``meet_bus_check_n8`` (a bank state flipped between layers)
   * - DR-49
     - A bit of a per-channel parameter in the output stage, of a requantized byte in its pipeline, of a beat in its write buffer or of the DMA's write data register flips after the drain re-check. The byte is written wrong and no check sees it, because every check of the engine is taken on the accumulators.
     - serious
     - The output path is checked from the parameters to the AXI write data register. The parameters carry a residue code with a tag of their k-group, quarter and load from the read beat that loads them, every stage of every requantization lane and every RAW word is checked against residues modulo 15 carried beside the datapath, the beat's strobes and flags carry a parity from the walk, and every finished beat carries a parity of each byte with its strobe and a copy of its last flag through the write buffer to the write data register, where it is checked as the beat is taken in and while it is presented. A failure fails the tile as a checker fault with syndrome bit 6 and the tile is retried.
     - ``upset_out_param``, ``upset_out_lane``, ``upset_out_force``, ``upset_out_buf``, ``upset_out_wreg``, ``upset_out_meet``, each at N = 8 and N = 32, and ``make faultsim-lane``
   * - DR-50
     - A beat's data flips in the AXI write data register while it waits for WREADY, so the slave writes a wrong byte and the tile is flagged for a retry. Before the tile's end report an error response or CTRL.ABORT starts the clean abort, which drops the tile's failure, so no retry rewrites the byte and the layer ends with a bus-error or ABORTED code and ``fault_o`` low.
     - serious
     - A flag set by any failure of the write data register while its beat is presented is kept for the layer, and a layer that ends through the clean abort with the flag set ends UNCORRECTABLE with ``fault_o``, whatever the first cause. The flag is not cleared by a successful retry, so the rule is conservative.
     - ``upset_out_abort_n8``, ``upset_out_abort_n32``
   * - DR-51
     - The WLAST flop of the write data register, or the beat count that forms it, flips while a beat waits for WREADY. The register check flags the tile, but an interconnect that follows WLAST closes or extends the burst, so the beats of the next burst land at the wrong address with passing codes, a burst lacks its beats and the layer hangs with a write outstanding.
     - serious
     - WVALID, WLAST, the send count, AWVALID with its hide flag, AWLEN, the queue pointers, the split flag and every burst length of the DMA's write side are kept in three copies read through a vote and rewritten from it at every edge, so one upset neither adds, drops nor reshapes a burst or a beat. Copies of WVALID, WLAST or the send count that disagree under a presented beat fail that beat's register check.
     - ``dma_n8``, ``dma_n32`` (scenario ``write_votes``), ``upset_out_wctl_n8``, ``upset_out_wctl_n32``
   * - DR-52
     - The WVALID flop sets spuriously after the last beat of a burst. The register still holds that beat, whose code matches, so the slave takes a one-beat burst for the next address and every later burst shifts by one beat. The same holds for a spurious AWVALID, which presents the stale address again with a matching parity.
     - serious
     - As DR-51: both valids and their payload controls are voted.
     - as DR-51
   * - DR-53
     - A beat is bound to its pixel only by the pixel's lowest bit, and the output address is not checked. A flip of the output walk's pixel count by two skips two pixels with every later beat still matching its position bit, so the tile is reported written with pixels missing. A flip of the address writes a pixel at another pixel's address, and a flip of a high k-group bit writes the tile into another plane, each with passing codes.
     - serious
     - A second walk of every drain job from the command port compares each bank read, each write request's address and length, each tile entry and the waiting job with the walk. A difference fails the beat of the pixel read with it, or every later pixel when requests or tile entries no longer pair with their flags, so the tile is retried.
     - ``upset_out_walk_n8``, ``upset_out_walk_n32``
   * - DR-54
     - Every layer puts k-group 0 in parameter buffer 0, so the previous layer's values sit there with the expected tag. One upset suppresses the write of one parameter beat of the next load, the load still reports done, and the channels of that quarter use the old values with matching codes, so every tile of the k-group is written wrong.
     - serious
     - Every load into a buffer toggles an epoch that is part of the tag, with the expected epoch kept apart on the lane side, and a load reports done only when each of its nine beats has been written, counted apart from the loader.
     - ``upset_out_pload_n8``, ``upset_out_pload_n32``
   * - DR-55
     - A stored parameter flips after its load. Every tile of the k-group that is drained later fails its output check, and the retry reads the same stored value, so the layer ends UNCORRECTABLE after one upset.
     - minor
     - None. Parameters are loaded once per k-group, as weights are, and a retry does not load them again. No wrong byte is written and ``fault_o`` rises, so the cost is availability. Listed in the known issues.
     - ``upset_out_param_n8``, ``upset_out_param_n32``
   * - DR-56
     - The lane check table used r(sum) for two different values, the residue of the low 32 bits and of the 33-bit sum, so a model built from it rejects fault-free data when the bias add carries.
     - minor
     - The architecture manual defines the prediction r(acc) + r(b), compares it at stage 2 with the residue of the low 32 bits plus the carry, and forms r(t) from the prediction less the carry and the sign of t.
     - ``make faultsim-lane`` (the fault-free netlist equals the independent model on every value)
   * - DR-57
     - The write data register check compared WLAST with the code's copy of last in every part of a request, so read literally every request split at 4 KiB fails.
     - minor
     - The copy of last is compared with WLAST only in the final part of a split, and with 0 in the first part, in the take-in check and the register check. The RTL already did this; the manual now says so.
     - ``top_util_3x3s2_n32`` and the other layers whose writes split at 4 KiB
   * - DR-58
     - A failure of the write data register in a cycle in which the DMA also takes a new beat could be charged to the new beat's tile.
     - minor
     - The register failure is formed from registers only and charged to the slot of the beat held in the register, taken in an earlier cycle. The RTL already did this; the manual now says so.
     - ``upset_out_wreg_n8``, ``upset_out_wreg_n32``
   * - DR-59
     - The round bit was stated as bit sh − 1 of u, which does not exist when sh = 0.
     - minor
     - The manual states that the round bit is 0 when sh = 0, as the datapath and the check form it.
     - ``top_model``, ``make faultsim-lane``
   * - DR-60
     - The error log's list of what appends an entry, and the row on a verdict taken in the cycle of a drain fault, named the drain re-check but not the output checks.
     - minor
     - The interface specification names failed output checks in both places.
     - ``upset_out_meet_n8``, ``upset_out_meet_n32``
   * - DR-61
     - A tile-last flag is raised in the array's sideband line before the head, on the last pixel of a pass that is not its tile's last. The head compared only pass-first and bank with the record, so every data lane took its row-sum snapshot early, and when the pass directly follows the other bank's last pass, that tile's snapshot is overwritten and it gets UNCORR as well.
     - minor
     - The head also compares the tile-first and tile-last flags with the sound record and drops and reports a pixel whose flags differ, so the upset fails only its own tile.
     - the fault campaign's sideband sites, which every campaign entry now draws
   * - DR-62
     - The pass-first flag of pixel 0 is lost in the sideband line between the head and the check point on a pass that directly follows the other bank's last pass. The checksum lane marks a tile's end by the next pass start, so it sees no end of the previous tile, which fails with a CHECKER verdict as well.
     - minor
     - The checksum lane takes its pass-first flag from the check point's line while the line and the pixel's record are sound, as for its bank.
     - ``fault_campaign_n8_s13``, ``fault_campaign_n32_s2``
   * - DR-63
     - A stuck select or sign fill in a requantization lane's shifter sets or clears a run of 4, 8, 16 or 32 bits of the quotient, an error of (2^j − 1) · 2^i that every modulus 2^K − 1 with K dividing j divides, so the residue check never flags it (12 faults of one lane at K = 4).
     - serious
     - The lane check also compares bits 63 − sh to 63 of the quotient with the sign of the product, from a mask decoded in the check. No shifter fault is left that is never flagged. At K = 4 and 8 no fault of the lane is left that is never flagged, and at K = 2 five faults of the multiplier are (``make faultsim-lane``).
     - ``make faultsim-lane``
   * - DR-64
     - The output stage's presented-request valid, the write buffer's queue pointers or its count of owed beats flips. A spurious valid or a pointer that jumps presents a stale request again, whose burst writes the next request's beats over a tile already written, and a count flipped upward stops the output stage from reporting idle.
     - serious
     - The request valid, the owed and discarded beat counts and the pointers, pending read and counts of every write-path queue are kept in three voted copies. A beat also carries a sequence tag of its place in the buffer, counted apart from the pointers, folded into its code as it enters and taken out as it leaves, so a beat read from the wrong slot fails the write data check.
     - ``upset_out_wreq_n8``, ``upset_out_wreq_n32``, ``upset_out_bufptr_n8``, ``upset_out_bufptr_n32``
   * - DR-65
     - A bit of a write request's address or length flips in the write buffer's request queue or in the presented request register, after the output walk's check and before the DMA forms the request parity at its port, so the burst is written at a wrong address with a matching parity.
     - serious
     - The write buffer forms the parity as the request is pushed and carries it through the queue to the DMA, which checks the request against it and no longer forms a parity of its own.
     - ``dma_n8``, ``dma_n32`` (scenario ``write_par``). No top-level test flips the queued request
   * - DR-66
     - A beat's request-last flag (or a RAW beat's half flag) flips between the walk and the write buffer. The beat fails its check, but the gate pairs requests with their results by that flag, so later beats of the layer leave in the wrong bursts.
     - minor
     - None yet. The misplaced beats fail the write data check or a drain re-check and the layer ends UNCORRECTABLE with ``fault_o`` in every case seen, instead of one retry. Listed in the known issues.
     - ``upset_out_flags_n8``, ``upset_out_flags_n32`` (known, failing)
