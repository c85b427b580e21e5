# Manteo-NPU

Manteo-NPU is a safety-checked INT8 convolution engine. An N × N weight-stationary MAC array (N = 32, 1,024 MACs) accumulates in INT32, and every output tile is checked with row and column checksums taken modulo 2^32 on the accumulators before requantization. A tile with one bad accumulator is corrected before it leaves, a tile that cannot be corrected is computed once more, and a second failure ends the layer and raises `fault_o`. The block is programmed over APB and reads and writes memory through one AXI4 master.

```
            APB                                                   irq_o  fault_o
             |                                                      ^      ^
   +---------v-----------------------------------------------------+------+---+
   |  mnt_cmd: registers, descriptor queue, loop nest, banks, retry, error log  |
   +----+-----------+-------------+---------------+---------------+------------+
        | tile jobs | k-group loads               | verdicts      | drains
   +----v-----+  +--v----------+  |               |               |
   | mnt_act  |  | mnt_wgt     |  |               |               |
   | scratch- |  | slot ring,  |  |               |               |
   | pad,     |  | filter x2,  |  |               |               |
   | im2col,  |  | row check   |  |               |               |
   | skew,    |  +--+------+---+  |               |               |
   | input    |     |shadow|rows  |               |               |
   | sums     |     v      v      |               |               |
   |    ------+->+-------------+  +---------+     |               |
   |          |  | mnt_array   |  | mnt_rck |     |               |
   |          |  | N x N MACs  |  | N lanes |     |               |
   |          |  | + checksum  |  +----+----+     |               |
   |          |  |   column    |       | row ref  |               |
   +----+-----+  +------+------+       v          |               |
        |               | psums   +---------------+--+   +--------v--------+
        |               +-------->| mnt_acc          |-->| mnt_out         |
        |                         | 2 banks, ABFT x2 |   | requantize, RAW |
        |                         +------------------+   +--------+--------+
   +----v--------------------------------------------------------v--------+
   |  mnt_dma: AXI4 master, 4 read clients, 1 write client, 8 + 8 outstanding |
   +-----------------------------------+-----------------------------------+
                                       v
                                  AXI4 8N bits
```

## Features

- One layer at a time from a 16-entry queue of descriptor addresses: 1×1, 3×3, 5×5 and 7×7 kernels, stride 1 or 2, zero padding, C and K up to 2,048 with at most 64 passes per tile.
- INT8 output with per-channel bias, INT32 multiplier, round-half-up shift, ReLU and saturation, or raw INT32 partial sums.
- Row and column syndromes in two compared copies, single-error correction in place, one retry, and an uncorrectable layer that raises `fault_o` with nothing written silently.
- Further checks behind the lone-syndrome rules: the checksum filter built twice, every weight row summed again at use, a per-pass total of the activations leaving the array, the sideband and pass tag of every value, and a re-check of the column identity of every pixel as it is written.
- Protection of the control state against single upsets: the array's pass record under parity with a pass-sequence and bank-ownership check built twice, the checksum lane's own sideband, pass-first flag and drain bank select, the weight loader's load position check and read bound, a parity on every DMA request up to the AXI address channel, the command processor's verdict acceptance, doubled loop nest, a tile bound armed from the feeder's report or the array's tile end, a doubled enable of the configuration check and parity on its bank, retry and drain records and on the layer configuration, and three voted copies of the control registers of the DMA's write side and of the write buffer's queues.
- Checks of the output path after the drain re-check: residue codes modulo 15 on the per-channel parameters (tagged with their k-group, quarter and load) and on every stage of every requantization lane and every RAW word, with the saturation and the quotient's sign run decided again in the check, a second walk of every drain job that compares each bank read, write address and tile entry, a parity of the beat's strobes and flags, and a parity of each byte with its strobe, tagged with the beat's place in the buffer, from the lane output through the write buffer to the AXI write data register, checked as the beat is taken in and while it is presented. A failure fails the tile with syndrome bit 6 and the tile is retried.
- Two progress bounds (a tile's verdict within 1,024 cycles of its last pixel, no more than 4,096 quiet cycles in a layer) that end a hung layer as uncorrectable with a TIMEOUT log entry, and a clean abort that ends whatever a unit's control state holds.
- An error log of 16 entries (layer, tile, channel, pixel, syndrome, kind) and counters of corrected tiles, retries and uncorrectable layers.
- One parameterized source for the product (N = 32) and the reduced build (N = 8).

The interface specification is in `doc/interface.rst`, the design in `doc/architecture.rst`, and the design review in `doc/design_review.rst`. The register header for software is `sw/mnt_regs.h`. The tool setup, with the tool and version of each step, is described in `tools/README.rst`, and the layout in `syn/README.rst`.

## Build and test

`make ci` runs the per-landing checks (lint, test, elab, coverage, formal, mutants and faultsim-sample), and `.ci/run` installs what they need and calls it. The other targets run outside CI.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, design and bound checkers |
| `make test` | unit and top-level tests of `dv/tests/regress.list` in the simulator, at N = 8 and N = 32, three in Verilator |
| `make elab` | the synthesis tool's elaboration check on both builds: no latch, loop, undriven or multiply driven net |
| `make coverage` | the top-level (N = 8) and unit tests in Verilator with line and branch coverage of the RTL and the test plan's cover points, against 90 % |
| `make formal` | proofs with SymbiYosys of the descriptor queue, the error log, the DMA, the tile scheduler with its progress bounds and the verdict logic, and the same properties as SVA in the simulator |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv`, deliberate test bugs each applied to a copy of the RTL, against the test that must catch it |
| `make faultsim-sample` | the stuck-at fault simulation flow on a fixed sample of 384 faults, failing below 99 % |
| `make faultsim` | stuck-at fault simulation of the N = 8 array and accumulator over a recorded top-level run, on netlists read by kyupy and a bit-parallel fault loop of the project's own, on a fixed sample of 20,000 faults (`FAULTSIM_SAMPLE=0` for the whole list, about 5 CPU hours), then the cross-check |
| `make faultsim-crosscheck` | a few faults of the array simulated by kyupy's own simulator and by the fault loop, compared on every array output in every cycle of the first 600 (`FAULTSIM_RUN` names the finished run, default `full`) |
| `make synth` | synthesis of both builds at the slow corner, worst paths and the cell share of the check logic, failing when either build misses the clock by the synthesis layout estimate |
| `make pnr` | the release check of the layout: `make pnr-top` at N = 32 and at N = 8, each the whole block with all eight units, then `make gls`, printing every verdict before it fails when any one fails |
| `make pnr-top N=8` | the whole block at N = 8 synthesized with the units kept, placed and routed under the OpenROAD flow scripts on ASAP7 at the slow and fast corners from one config and one SDC, its reports checked and its routed netlist proved equal to its RTL (`N=32` for the product) |
| `make gls` | the routed N = 8 netlist of the whole block in the top-level smoke test, started from unknown values (`make gls-units` runs the same on a synthesis that keeps the units' ports) |
| `make faultsim-lane` | stuck-at fault simulation of one requantization lane with its check, at the moduli 3, 15 and 255, over operands drawn for an independent model of the requantization |
| `make cases` | regenerates the independent reference layers of `dv/tests/cases` with NumPy and onnxruntime in a virtual environment |

Results are written under `build/`. The fault simulation installs kyupy, NumPy and numba (which kyupy uses to compile its simulation kernels) in a virtual environment under `build/`.

## Measured results

Each figure was measured by the make target named with it, at N = 32 unless stated. The utilization runs use the testbench memory with a fixed latency of 100 cycles for read data and write responses and no backpressure, and count cycles from the descriptor read to the last write response.

| Figure | Value | Target | Target of `make` |
|---|---|---|---|
| MAC utilization, 3×3 stride 1, C = K = 64, 56×56 | 97.4 % | ≥ 90 % | `test` (`top_util_3x3s1_n32`) |
| MAC utilization, 3×3 stride 2, C = K = 64, 28×28 from 56×56 | 85.3 % | ≥ 80 % | `test` (`top_util_3x3s2_n32`) |
| MAC utilization, 1×1, C = K = 256, 28×28 | 86.1 % | ≥ 80 % | `test` (`top_util_1x1_n32`) |
| Worst verdict latency after a tile's last accumulation | 23 cycles | ≤ 48 | `test` (every top-level test) |
| Stuck-at faults of the array and accumulator that change an output and are flagged, N = 8 | 99.77 % (12,854 of 12,884) in a sample of 20,000 of 303,950 faults, 95 % lower bound 99.67 %; the CI sample of 384: 99.58 % (237 of 238), 95 % lower bound 97.66 % | ≥ 99 % | `faultsim`, `faultsim-sample` |
| Stuck-at faults of one requantization lane with its check that change a byte and are flagged, modulus 15 | 99.24 % at the first wrong byte and 95.60 % at every wrong byte (30,598 of 32,007), none never flagged, over 3,000 operand sets | none set | `faultsim-lane` (run as the last step of `faultsim`) |
| Check and duplicated logic, N = 32 | 18.3 % of cells (118,318 of 645,242) | ≤ 8 % | `synth`, missed |
| Synthesized cells, N = 32 and N = 8 | 645,242 and 281,150 | | `synth` |
| Timing at 2.5 ns, slow corner, whole block | met by 65 ps at N = 32 and by 3 ps at N = 8, by the synthesis layout estimate | met | `synth` |
| Layout of the whole block, N = 32 | 869,297 cells with 116 macros, 254,257 µm², every net routed, no router DRC violation, setup slack +267.8 ps (WC) and +651.0 ps (BC), hold slack +53.5 ps (WC) and +12.6 ps (BC), no transition or capacitance violation, 13 minutes on 8 cores | routed, no DRC violation, no negative slack | `pnr` (`pnr-top N=32`) |
| Layout of the whole block, N = 8 | 415,629 cells with 24 macros, 61,569 µm², every net routed, no router DRC violation, setup slack +248.7 ps (WC) and +619.1 ps (BC), hold slack +77.4 ps (WC) and +16.7 ps (BC), no transition or capacitance violation, 5 minutes on 8 cores | routed, no DRC violation, no negative slack | `pnr` (`pnr-top N=8`) |
| Equivalence of the routed netlists with their RTL | proved at N = 32 in 3 minutes 16 seconds and at N = 8 in 1 minute 6 seconds | proved | `pnr` |
| Gate-level smoke test of the routed N = 8 netlist from unknown values | passes (20 checks) on the netlist of the layout above, every control output known two clock edges after the reset is released | passes, control outputs known after reset | `pnr` (`gls`) |
| RTL line and branch coverage, N = 8 | 97.2 % of lines and 98.1 % of branches after the listed exclusions, 28 of 30 cover points (the two of `cg_out_check` are sampled only by upset tests, which the Verilator build leaves out) | ≥ 90 % | `coverage` |
| Planted faults | 30 deliberate test bugs: 28 caught, 2 waived as equivalent | all caught or proved | `mutants` |
| Proofs | 9 SymbiYosys jobs proved (the DMA write path to a depth of 9), the same properties pass as SVA in 6 simulations | all proved | `formal` |

The check share is by module (`make synth` prints the table): the two syndrome copies 30,079 cells, the residue checks of the 16 requantization lanes 19,051 with 9,707 in the residue folds of all output-stage checks, the row checker 15,388, the checksum column 13,699, the input sums 6,759, the parameter codes 3,635, the second walk of the output stage 2,878, the exit check 2,312, the drain re-check 2,248, and under 2,000 each for the remaining checks of the array, the accumulator, the weight loader, the command processor, the DMA and the output stage.

## Known issues

This version is not released. The output path is now checked, but a flip of a beat's request-last flag before the write buffer still ends its layer UNCORRECTABLE instead of a retry, and several registers of the write path are still single flops whose upsets have not been analysed one by one.

- Check and duplicated logic take 18.3 % of the synthesized cells at N = 32 against the 8 % budget, missed after two attempts at leaner checks (15.8 % and then 12.2 % before the output path was checked). The structures that the requirements mandate (checksum column, row checker, two syndrome copies, input sums, two filter builders) take 10.5 % on their own. The checks of the output path added about 38,000 cells (5.9 %), most of them the residue checks of the 16 requantization lanes. No check was removed or weakened to reach the figure.
- A flip of a beat's request-last flag (or, in a RAW layer, its half flag) between the walk and the write buffer is caught, but the gate pairs requests with their results by that flag, so the later beats of the layer leave in the wrong bursts. Their beats fail the write data check or a later tile's drain re-check and the layer ends UNCORRECTABLE with `fault_o` (or through the stall bound at N = 32) instead of one retry (`upset_out_flags_n8`, `upset_out_flags_n32`, known). Every such layer seen ended with `fault_o`.
- Several registers of the write path are still single flops: the count of a tile's requests and of write responses, the beat count of a request at the gate, the gate's failure state and the slots of the tile tracker in the output stage, the address, final flag and response registers of the DMA's write side, and its B and AR sides. Their upsets have been reasoned about but not injected, and an upset of a count could end a tile's write early or late.
- Most single upsets of control state that are caught end the layer as uncorrectable rather than being retried: a caught weight-load upset (slots are not fetched again), a parameter corrupted after its load or a parameter write lost in its load (parameters are not loaded again, DR-55), a record check of the command processor (its records, the layer configuration and the DMA's requests), and many flips of the feeder's tile-last or pass-first flag (9 of 14 tile-last flips in `upset_feed_n8`). A flip of the feeder's tile-last flag can also leave a row reference in the row checker that no tile takes, and the layer then ends through the stall bound after about 4,096 cycles. This costs availability, not correctness.
- A layer that ends through the clean abort after a write data register failed its check while its beat was presented ends UNCORRECTABLE even when the tile's retry has already written the beat again, because the engine does not track which tiles were written again.
- The residue code modulo 15 misses a wrong value whose error is a multiple of 15. One lane with its check flags 99.24 % of the stuck-at faults that change a byte at the first wrong byte and 95.60 % at every wrong byte, and no fault of the lane is left that is never flagged (`make faultsim-lane`). The misses at some values lie in the multiplier's partial products, in runs of the shifter below the checked sign bits and in the stage enables.
- The write buffer's code binds a beat to its place by an 8-bit sequence tag, so a beat read from a slot 256 beats away passes.
- Of the stuck-at faults of the fault-simulation sample that change an output and are not flagged, all but one lie in the first copy of the array's pass-sequence check, where a stuck pass count, parity, bank flag, last-pass compare or pass-start gate loses a tile's end. The other is the accumulator's drain read enable at the one inverter that synthesis shares between the holds of the two drain bank selects, so both selects stay at bank 1 and later drains of bank 0 return words of bank 1 that pass the re-check. The first tile each fault changes is flagged or gets no verdict, so the retry or the tile bound ends the layer with `fault_o`, but the open replay shows later tiles of the same layer with CLEAN verdicts. The fault-simulation figure is from a sample of the fault list.
- A flipped configuration field is reported one cycle after the flip and the abort follows a few cycles later, so a request formed from the flipped value in that window can still reach the bus. The layer then ends UNCORRECTABLE with `fault_o`, so such a write is not silent. A DMA address register that flips while its burst waits for AWREADY or ARREADY changes the address under valid, which no design can prevent, and is reported the same way.
- Two upsets in one tile, one in a data accumulator and one of the same value in the checksum lane at the same pixel, leave a single row syndrome and pass the drain re-check, so the tile is written as ROW_CHECK with a wrong value. The requirement covers two corrupted data values, which are always flagged.
- A lost input-sum pulse is flagged on its own pass and can also flag the passes whose sums arrived before its deadline, so more tiles than needed are retried. No wrong data is written.
- In `upset_cfg_n32` (known) a flip of W_IN from 20 to 52 is caught by the configuration parity, but before the abort the feeder reads scratchpad words that were never written. In the four-state simulator their unknown values reach the array's fault output, the array never reports idle and the layer does not end. The same test with every register and memory started from random two-state values (`upset_cfg_n32_rs`) passes, W_IN flip included, so the hang is shown only for unknown values, which silicon does not hold.
- The DECERR sweep of `abort_wreq` acts on its errors before the weight requests that wait inside the block, so only CTRL.ABORT meets a waiting request there. At N = 8 the wait depends on a fixed placement of the 10 × 10 layer, and the test fails if no request waits.
- The write-path properties of the DMA are proved to a depth of 9 cycles, not for all time, and the scheduler proof closes its induction at step 3 of 4.
- The formal fault list (`make formal-faults`, outside CI) holds entries of the DMA whose text is no longer in the RTL, so that target stops on them.
- The layouts are checked by the router's own DRC alone. No KLayout DRC or LVS is run, and the memory macros are abstracts without layout.
- The port delays count from the clock at one flop of the block, the first that the timer lists as the constraints are read (`u_acc/busy_q[0]`), and not from a latency chosen for the purpose. In the N = 32 layout its clock rises at 619.8 ps at WC, against 424.6 to 664.5 ps over every clock pin of the block, so an output path launched by the earliest-clocked flop is given up to 195 ps more time than if the delays counted from that flop, and an input path captured by it up to 195 ps less. The slack of the port paths against other reference points has not been measured.
- Some margins are thin. By the synthesis layout estimate N = 8 meets the clock by 3 ps, on the accumulator lane's read-modify-write add, and the routed blocks meet hold at BC by 12.6 ps (N = 32) and 16.7 ps (N = 8).
- `upset_out_lane` passes at its regression seed at both sizes but fails at 4 of 30 other stimulus seeds at N = 8 (12, 25, 28, 30) and at 1 of 10 at N = 32 (7), from the test's own expectations, the same as on the RTL before the lane check's last change. At 12 and 28 (N = 8) and 7 (N = 32) the flipped bit of `coarse_s7` lies below the fine shift amount, so the shifter drops it. Nothing is flagged and the scoreboard finds no wrong byte, while the test expects a flag. At 25 and 30 the flip lands on the last pixel of the tile before, which the check flags and logs there, while the test expects the tile it waits on.
