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

The checks run with `make ci`, which is what `.ci/run` calls:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, design and bound checkers |
| `make test` | unit and top-level tests of `dv/tests/regress.list` in the simulator, at N = 8 and N = 32, one in Verilator |
| `make elab` | the synthesis tool's elaboration check on both builds: no latch, loop, undriven or multiply driven net |
| `make mutants` | planted faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL, against the test that must catch it |
| `make synth` | synthesis of both builds at the slow corner, worst paths and the cell share of the check logic |

Results are written under `build/`.

## Measured results

The figures below were measured by the make target named with each.

| Figure | Value | Target |
|---|---|---|
| Regression (`make test`) | see the closing line of the run | all pass |

## Known issues

- The accumulator word of a tile is not checked between its last write and the drain (design review DR-14). An upset of a stored word in that window reaches memory.
- Utilization, verdict latency and synthesis figures are not yet recorded here.
