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
- Further checks behind the lone-syndrome rules: the checksum filter built twice, every weight row summed again at use, exit sums of the activations leaving the array, and the sideband and pass tag of every value.
- An error log of 16 entries (layer, tile, channel, pixel, syndrome, kind) and counters of corrected tiles, retries and uncorrectable layers.
- The clean abort for bus errors, software aborts and uncorrectable tiles.
- One parameterized source for the product (N = 32) and the reduced build (N = 8).

The interface specification is in `doc/interface.rst`, the design in `doc/architecture.rst`, and the design review in `doc/design_review.rst`. The register header for software is `sw/mnt_regs.h`. The tool setup is described in `tools/README.rst`.

## Build and test

The checks run with `make ci` (lint, test, elab, coverage, formal and mutants), which is what `.ci/run` calls:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, design and bound checkers |
| `make test` | unit and top-level tests of `dv/tests/regress.list` in the simulator, at N = 8 and N = 32, one in Verilator |
| `make elab` | the synthesis tool's elaboration check on both builds: no latch, loop, undriven or multiply driven net |
| `make coverage` | the top-level and unit tests in Verilator with line and branch coverage of the RTL and the test plan's cover points, against 90 % |
| `make formal` | proofs with SymbiYosys of the descriptor queue, the error log, the DMA, the tile scheduler and the verdict logic, and the same properties as SVA in the simulator |
| `make mutants` | planted faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL, against the test that must catch it |
| `make synth` | synthesis of both builds at the slow corner, worst paths and the cell share of the check logic |
| `make faultsim` | stuck-at fault simulation of the N = 8 array and accumulator with kyupy over a recorded top-level run, on a fixed sample of 20,000 faults (`FAULTSIM_SAMPLE=0` for all), against 99 % |
| `make faultsim-sample` | the same flow on 384 faults in about five minutes, for CI |
| `make cases` | regenerates the independent reference layers of `dv/tests/cases` with NumPy and onnxruntime in a virtual environment |

Results are written under `build/`.

## Measured results

Each figure was measured by the make target named with it, at N = 32 unless stated. The utilization runs use the testbench memory with a fixed latency of 100 cycles for read data and write responses and no backpressure, and count cycles from the descriptor read to the last write response.

| Figure | Value | Target | Target of `make` |
|---|---|---|---|
| MAC utilization, 3×3 stride 1, C = K = 64, 56×56 | 97.4 % | ≥ 90 % | `test` (`top_util_3x3s1_n32`) |
| MAC utilization, 3×3 stride 2, C = K = 64, 28×28 from 56×56 | 85.3 % | ≥ 80 % | `test` (`top_util_3x3s2_n32`) |
| MAC utilization, 1×1, C = K = 256, 28×28 | 86.1 % | ≥ 80 % | `test` (`top_util_1x1_n32`) |
| Worst verdict latency after a tile's last accumulation | 16 cycles | ≤ 48 | `test` (every top-level test) |
| Synthesized cells, N = 32 | 704,243 | | `synth` |
| Synthesized cells, N = 8 | 277,116 | | `synth` |
| Timing at 2.5 ns, slow corner, N = 32 | met by 67 ps by the synthesis layout estimate | met | `synth` |
| Check and duplicated logic, N = 32 | 15.8 % of cells | ≤ 8 % | `synth`, missed |
| RTL line and branch coverage, N = 8 | 100 % of lines and branches after the listed exclusions, 28 of 28 cover points | ≥ 90 % | `coverage` |
| Planted faults | 28 of 30 caught, 2 waived as equivalent | all caught or proved | `mutants` |
| Stuck-at faults of the array and accumulator flagged, N = 8 | 99.73 % of those that change an output, in a sample of 20,000 of 331,396 (95 % lower bound 99.62 %) | ≥ 99 % | `faultsim` |
| Proofs | 9 SymbiYosys jobs proved, the same properties pass as SVA in 6 simulations | all proved | `formal` |

## Known issues

- Check and duplicated logic take 15.8 % of the synthesized cells at N = 32 against the 8 % budget. The largest parts are the two syndrome copies, the row checker, the exit-sum check with its input-sum queue, the checksum column, the input sums and the drain re-check; `make synth` prints the breakdown by module. No mandated check was removed, and the checks have not yet been made leaner.
- The synthesis timing figure is the tool's layout estimate. Before repair, the write-mask pins of the accumulator macros are driven by unbuffered nets of high fan-out and show up to −1.3 ns of slack in the raw path report. Place and route (`make pnr`) has not been run.
- A lost input-sum pulse is flagged on its own pass and can also flag the passes whose sums arrived before its deadline, so more tiles than needed are retried. No wrong data is written.
- Upsets of the array's own per-pass record are found by its parity bits and the tile is retried, but the top-level tests that inject them are not written yet.
- Two upsets in one tile, one in a data accumulator and one of the same value in the checksum lane at the same pixel, leave a single row syndrome and pass the drain re-check, so the tile is written as ROW_CHECK with a wrong value. The requirement covers two corrupted data values, which are always flagged.
- Place and route, the equivalence check of a routed netlist and gate-level simulation have not been built.
- Stuck-at faults that break the per-pass record of the array's sideband check, and a stuck pixel bit in the first accumulator lane, change tiles without a flag. In the recorded run each of them is flagged or gets no verdict at the first tile it changes, so the engine would end the layer there through the retry or the tile bound, but a layer of single-pass tiles (1×1, C ≤ N) would be written wrong with CLEAN verdicts under the pixel fault. The fault-simulation figure is from a sample, because the whole list takes about four hours on two cores.
