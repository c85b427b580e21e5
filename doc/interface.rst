Manteo-NPU interface specification
==================================

Manteo-NPU is programmed through an APB register file and reads and writes memory through one AXI4 master port. Software places layer descriptors, tensors, weights and parameter tables in memory and pushes the address of each descriptor into a 16-entry queue. The engine runs the queued layers one after another, checks every output tile with row and column checksums modulo 2^32, and reports the end of each layer through a status register and an interrupt. A layer that cannot be computed correctly raises ``fault_o`` for the safety island.

The block is built for an array dimension N. The product has N = 32. A reduced build with N = 8 has the same behaviour with every N-dependent size scaled as the tables below give. Sizes are in bytes unless stated.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, all ports are synchronous to its rising edge
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - APB control
   * - ``apb_paddr_i``
     - in
     - 12
     - APB byte address, bits 1:0 ignored
   * - ``apb_pwdata_i``
     - in
     - 32
     - APB write data
   * - ``apb_prdata_o``
     - out
     - 32
     - APB read data
   * - ``apb_pready_o``
     - out
     - 1
     - APB ready
   * - ``apb_pslverr_o``
     - out
     - 1
     - APB error, valid with ``apb_pready_o``
   * - ``axi_aw*``, ``axi_w*``, ``axi_b*``
     - 
     - 
     - AXI4 write channels: ``awid`` (4), ``awaddr`` (32), ``awlen`` (8), ``awsize`` (3), ``awburst`` (2), ``awvalid``, ``awready``, ``wdata`` (8N), ``wstrb`` (N), ``wlast``, ``wvalid``, ``wready``, ``bid`` (4), ``bresp`` (2), ``bvalid``, ``bready``
   * - ``axi_ar*``, ``axi_r*``
     - 
     - 
     - AXI4 read channels: ``arid`` (4), ``araddr`` (32), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2), ``arvalid``, ``arready``, ``rid`` (4), ``rdata`` (8N), ``rresp`` (2), ``rlast``, ``rvalid``, ``rready``
   * - ``irq_o``
     - out
     - 1
     - interrupt, level, high while any enabled interrupt status bit is set
   * - ``fault_o``
     - out
     - 1
     - uncorrectable layer, level, high until cleared through CTRL

AXI signals not listed (cache, protection, lock, QoS, user) are not driven by the block and are tied by the integrator.

Reset
-----

``rst_ni`` resets the whole block asynchronously. Its release is synchronized inside the block, and the block leaves reset in the second rising edge of ``clk_i`` after ``rst_ni`` rises. While ``rst_ni`` is low and until that edge, ``apb_pready_o``, ``axi_arvalid_o``, ``axi_awvalid_o``, ``axi_wvalid_o``, ``axi_rready_o``, ``axi_bready_o``, ``irq_o`` and ``fault_o`` are low, so no port accepts or starts a transfer. An APB access that is started during this time, or is in its access phase when ``rst_ni`` falls, waits with ``apb_pready_o`` low and completes normally in the first cycle after the release. From that cycle on every register holds its reset value and the block is idle with an empty queue.

Reset clears every register, counter, queue and the error log, and drops every outstanding AXI transaction without waiting for its data or response. Memories inside the block are not cleared, and nothing depends on their contents. Because a transaction dropped by the block may still be owed data or a response by the interconnect, the integration must follow one of two rules: the engine's interconnect port is reset together with the engine, or software first aborts the running layer (CTRL.ABORT), waits until STATUS.BUSY is 0, and only then asserts ``rst_ni``.

APB
---

The APB slave has no wait states once the block is out of reset: ``apb_pready_o`` is high in the access phase of every transfer. An access to an address not listed below reads 0 and ignores writes without an error. ``apb_pslverr_o`` is raised only for a refused push into the descriptor queue.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - see text
     - bits 31:16 are 0x4D4E, bits 15:8 the version (0x01), bits 7:0 the array dimension N
   * - 0x004
     - CTRL
     - WO
     - 0
     - write-one pulses: bit 0 RESUME, bit 1 ABORT, bit 2 FLUSH, bit 3 FAULT_CLR, reads 0
   * - 0x008
     - STATUS
     - RO
     - 0
     - bit 0 BUSY, bit 1 HALTED, bit 2 FAULT, bit 3 ABORTING, bits 12:8 queue level (0 to 16)
   * - 0x00C
     - QUEUE_PUSH
     - WO
     - 
     - write pushes a descriptor address, reads 0
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 LAYER_DONE, bit 1 LAYER_ERROR, bit 2 CORRECTED, bit 3 LOG_OVERFLOW
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - enables for the IRQ_STATUS bits, bits 3:0
   * - 0x018
     - LAYER_STATUS
     - RO
     - 0
     - last ended layer: bits 3:0 code, bits 10:8 client of a bus error, bits 31:16 layer ID
   * - 0x01C
     - ERR_ADDR
     - RO
     - 0
     - start address of the burst of the last bus error
   * - 0x020
     - LAYER_CYCLES
     - RO
     - 0
     - clock cycles of the last ended layer, from the cycle after STATUS.BUSY first reads 1 for it (two cycles before the ARVALID of its descriptor read) through its end cycle
   * - 0x024
     - CNT_LAYERS
     - RO
     - 0
     - layers ended with code OK
   * - 0x028
     - CNT_CORRECTED
     - RO
     - 0
     - tiles written after a CORRECTED, ROW_CHECK or COL_CHECK verdict
   * - 0x02C
     - CNT_RETRIES
     - RO
     - 0
     - tiles computed a second time
   * - 0x030
     - CNT_UNCORR
     - RO
     - 0
     - layers ended with code UNCORRECTABLE
   * - 0x034
     - CNT_LOG_DROPPED
     - RO
     - 0
     - error-log entries dropped because the log was full
   * - 0x040
     - LOG_STATUS
     - RO
     - 0
     - bits 4:0 number of entries in the error log (0 to 16)
   * - 0x044
     - LOG_POP
     - WO
     - 
     - any write removes the oldest entry, reads 0
   * - 0x048 to 0x054
     - LOG_ENTRY0 to LOG_ENTRY3
     - RO
     - 0
     - the oldest entry of the error log, all zero when the log is empty

Bits not listed read 0, and writes to them are ignored. Counters are 32 bits wide, wrap to zero, and are cleared only by reset.

STATUS.BUSY is 1 from the cycle a descriptor address leaves the queue until the cycle its layer ends. CTRL.ABORT acts on a layer in every cycle in which STATUS.BUSY reads 1, from before its descriptor is read up to the cycle before its end, unless the layer is already ending through the clean abort. STATUS.HALTED is 1 while the queue is halted after a layer that ended with a code other than OK. STATUS.FAULT follows ``fault_o``. STATUS.ABORTING is 1 while a layer is ending through the clean abort, from the cycle after the first cause of the abort is acted on until BUSY falls. After CTRL.ABORT it rises in the cycle after the access phase, and after an error response three cycles after its handshake.

``irq_o`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is 1, and it follows a change of either register by at most one cycle. IRQ_STATUS bits are set by events and cleared by writing 1. LAYER_DONE is set when a layer ends with code OK, LAYER_ERROR when a layer ends with any other code, CORRECTED when a tile is written after a CORRECTED, ROW_CHECK or COL_CHECK verdict, and LOG_OVERFLOW when an error-log entry is dropped.

Queue and layer sequence
------------------------

A write to QUEUE_PUSH adds the written address to the tail of the queue. The address must be a multiple of 64. A push into a queue that holds 16 addresses, or of an address that is not a multiple of 64, is answered with ``apb_pslverr_o`` and changes nothing.

When no layer is running, the queue is not halted and not empty, the engine removes the head address and reads the 64-byte descriptor at it. It then validates the descriptor. A descriptor that fails validation ends the layer with code REJECTED at once, without any further memory access. A valid descriptor runs its layer to the end. A layer's first read of weights, parameters or activations is issued only after the previous layer has ended, which includes the last write response of its outputs.

A layer ends with one of the codes below. At its end, LAYER_STATUS and LAYER_CYCLES are written and the matching IRQ_STATUS bit and counter are updated. A layer ends in the last cycle in which STATUS.BUSY reads 1. LAYER_STATUS, LAYER_CYCLES, IRQ_STATUS and the counters read their new values from the next cycle. After any code other than OK the queue halts, and it stays halted until software writes CTRL.RESUME.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0
     - OK
     - every tile written
   * - 1
     - REJECTED
     - the descriptor failed validation
   * - 2
     - RD_SLVERR
     - a read response was SLVERR
   * - 3
     - RD_DECERR
     - a read response was DECERR
   * - 4
     - WR_SLVERR
     - a write response was SLVERR
   * - 5
     - WR_DECERR
     - a write response was DECERR
   * - 6
     - ABORTED
     - software wrote CTRL.ABORT
   * - 7
     - UNCORRECTABLE
     - a tile failed its checks twice, or a progress bound was passed

LAYER_STATUS bits 31:16 hold 0 when the layer ended before its descriptor was read, that is, when any beat of the descriptor read got an error response, or when CTRL.ABORT or another cause of the clean abort was acted on no later than the cycle after the handshake of the descriptor's last beat. For codes 2 to 5, LAYER_STATUS bits 10:8 give the client whose transfer failed (0 descriptor, 1 parameters, 2 weights, 3 activations, 4 output write) and ERR_ADDR the start address of that burst. Only the first error response of a layer is recorded, the first by the cycle of its handshake. A write error response can wait inside the block while read error responses arrive, but it is held only behind a read error of the same cycle, which is recorded in its place. For other codes bits 10:8 are 0 and ERR_ADDR keeps its previous value.

CTRL.ABORT ends a running layer through the clean abort. CTRL.FLUSH removes every address from the queue and does not affect a running layer. CTRL.RESUME clears HALTED. CTRL.FAULT_CLR sets ``fault_o`` low. Several bits may be written at once, and each takes effect.

Clean abort
~~~~~~~~~~~

A bus error, a software abort and an uncorrectable tile end the layer through the clean abort. The engine issues no new AXI address later than 8 cycles after the access phase of the ABORT write or the error response, lets every AXI transaction it has issued complete (read data is discarded, write bursts whose address was issued send all their data), starts no new pass and no new tile output, and ends the layer with its code when nothing is outstanding. Every output byte written during the layer is correct, except in a layer in which the AXI write data register failed its check while its beat was presented (see Tiles and checks). Such a layer ends with code UNCORRECTABLE and ``fault_o`` when it ends through the clean abort, even where the tile's retry has already written the beat again, because the engine does not track which tiles have been written again.

A cause of the clean abort is acted on in the cycle given below.

* An error response is acted on two cycles after its handshake.
* CTRL.ABORT is acted on in the access phase of its write.
* A passed progress bound is acted on in the cycle in which it is passed.
* A second failing verdict of a tile is acted on in the cycle after the verdict is taken.
* A failed check of the command processor's own records is acted on in the first cycle in which the failing record is checked (for a refused verdict, the cycle after it is taken).

The first cause that is acted on gives the layer its code. Of causes acted on in the same cycle, a second failure, a passed bound or a record check comes first, then a bus error, then CTRL.ABORT. From the next cycle the layer is ending through the clean abort, and a later cause changes neither the code nor ``fault_o``, with one exception: a layer in which the AXI write data register failed its check while its beat was presented, at any time from the layer's start, ends with code UNCORRECTABLE and ``fault_o`` rises, whatever the first cause was. The tile of that beat may have been written wrong on the bus, and the retry that would write it again does not run during the abort. LAYER_STATUS bits 10:8 and ERR_ADDR are then not written. Otherwise a later cause registers no bus error, and appends no record-check entry, because the records are not checked while the layer aborts. No record of the command processor is checked between layers either, because the next layer start writes them again. A layer never ends before an error response that it has received is acted on, so an error response that is the last response of a layer whose tiles are all written ends that layer with the error's code. Tiles not yet written stay unwritten, and a tile whose output was being written when the abort began can be partly written.

Layer descriptor
----------------

A descriptor is 16 little-endian 32-bit words at a 64-byte aligned address. Words 12 to 15 and the bits not listed are reserved and ignored.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 15:0
     - LAYER_ID
     - copied to LAYER_STATUS and the error log
   * - 0
     - 17:16
     - KSIZE
     - kernel size R: 0 is 1×1, 1 is 3×3, 2 is 5×5, 3 is 7×7
   * - 0
     - 18
     - STRIDE2
     - stride s is 2 when set, else 1
   * - 0
     - 22:20
     - PAD_TOP
     - rows of zero padding above the input
   * - 0
     - 26:24
     - PAD_LEFT
     - columns of zero padding left of the input
   * - 0
     - 28
     - RELU
     - negative requantized outputs become 0
   * - 0
     - 29
     - RAW
     - write INT32 accumulators instead of INT8 outputs
   * - 1
     - 12:0
     - C
     - input channels
   * - 1
     - 28:16
     - K
     - output channels
   * - 2
     - 9:0, 25:16
     - H_IN, W_IN
     - input height (bits 9:0) and width (bits 25:16)
   * - 3
     - 9:0, 25:16
     - H_OUT, W_OUT
     - output height and width
   * - 4
     - 31:0
     - IN_BASE
     - input tensor address
   * - 5
     - 31:0
     - IN_PLANE
     - input plane stride
   * - 6
     - 31:0
     - IN_ROW
     - input row stride
   * - 7
     - 31:0
     - WGT_BASE
     - weight blob address
   * - 8
     - 31:0
     - PARAM_BASE
     - parameter table address
   * - 9
     - 31:0
     - OUT_BASE
     - output tensor address
   * - 10
     - 31:0
     - OUT_PLANE
     - output plane stride
   * - 11
     - 31:0
     - OUT_ROW
     - output row stride

Validation
~~~~~~~~~~

With ``CG = ceil(C/N)``, ``KG = ceil(K/N)`` and ``P = CG · R²``, a descriptor is valid when all of the following hold. Otherwise the layer ends with code REJECTED.

* 1 ≤ C ≤ 2048, 1 ≤ K ≤ 2048 and P ≤ 64.
* 1 ≤ H_IN, W_IN, H_OUT, W_OUT ≤ 512.
* ``CG · H_IN · W_IN`` ≤ 8192 (N = 32) or 2048 (N = 8), the scratchpad size in words.
* PAD_TOP ≤ R − 1 and PAD_LEFT ≤ R − 1.
* IN_BASE, IN_PLANE, IN_ROW, WGT_BASE, PARAM_BASE, OUT_BASE, OUT_PLANE and OUT_ROW are multiples of N.

Memory layouts
--------------

A word is N bytes, one AXI beat. Tensors are channel-blocked: a word holds N channels of one pixel, and a tensor is a set of planes of N channels, each a set of rows of words.

.. list-table::
   :header-rows: 1

   * - Data
     - Address of one element
   * - input, channel c at (y, x)
     - ``IN_BASE + (c div N)·IN_PLANE + y·IN_ROW + x·N + (c mod N)``
   * - weight w[ky][kx][c][k]
     - ``WGT_BASE + ((g·P + j)·N + (c mod N))·N + (k mod N)`` with ``g = k div N`` and ``j = (ky·R + kx)·CG + (c div N)``
   * - bias of output channel k
     - ``PARAM_BASE + 9N·g + 4·(k mod N)``, INT32
   * - multiplier of k
     - ``PARAM_BASE + 9N·g + 4N + 4·(k mod N)``, INT32
   * - shift of k
     - ``PARAM_BASE + 9N·g + 8N + (k mod N)``, bits 5:0, 0 to 63, bits 7:6 ignored
   * - INT8 output, channel k at (oy, ox)
     - ``OUT_BASE + g·OUT_PLANE + oy·OUT_ROW + ox·N + (k mod N)``
   * - INT32 output (RAW), channel k at (oy, ox)
     - ``OUT_BASE + g·OUT_PLANE + oy·OUT_ROW + ox·4N + 4·(k mod N)``, little-endian

Input bytes of channels at or above C and weights of rows at or above C are never used, so they may hold any value. Output bytes of channels at or above K are never written: their write strobes are low. Weights of output channels at or above K may hold any value. The parameter table is read only for INT8 layers.

Computation
-----------

For every output channel k < K and output pixel (oy, ox) the accumulator is

``A[k][oy][ox] = Σ w[ky][kx][c][k] · in[c][oy·s + ky − PAD_TOP][ox·s + kx − PAD_LEFT]``

over ky, kx < R and c < C, where weights and inputs are signed INT8 and an input outside the H_IN × W_IN plane is 0. The sum is exact in INT32 within the limits above.

In RAW mode the output is A. Otherwise, with the channel's bias b, multiplier m and shift sh, the output is computed exactly, without intermediate overflow:

#. ``t = A + b`` taken modulo 2^32 as a signed 32-bit value,
#. ``u = t · m`` as a signed 64-bit product,
#. ``v = u`` when sh is 0, else ``v = floor((u + 2^(sh−1)) / 2^sh)``, which rounds half up,
#. ``v = max(v, 0)`` when RELU is set,
#. the output is v saturated to the range −128 to 127.

Tiles and checks
----------------

The output of a layer is split into k-groups of N channels (group g holds channels g·N to g·N + N − 1) and into tiles of 8N output pixels in raster order (pixel index ``oy·W_OUT + ox``). Tile t of k-group g holds pixels t·8N up to the last pixel, at most 8N of them, and its tile index in the layer is ``g·T + t`` with ``T = ceil(H_OUT·W_OUT / 8N)``. Channels at or above K inside the last k-group are computed and checked like the others but not written.

Every tile is checked before any of its output reaches the AXI write channel. With A[k][p] the tile's accumulators for lane k (channel g·N + k) and tile pixel p, taken modulo 2^32, the engine forms a row syndrome for every lane k

``row[k] = Σp A[k][p] − Σp Σr Σ w[r][k]·a[r][p]`` (the second term computed independently of the array from the weights and the sums of the inputs)

and a column syndrome for every pixel p of the tile

``col[p] = Σk A[k][p] − Σk Σr w[r][k]·a[r][p]`` (the second term computed by a checksum column whose weights are the sums of each weight row).

In a fault-free tile every syndrome is zero. The engine keeps two copies of the syndromes, and three further checks watch the weights, the activations inside the array and the sideband that places each value in its accumulator. The verdict of a tile is one of these kinds, in this order of precedence.

.. list-table::
   :header-rows: 1

   * - Kind
     - Name
     - Condition
     - Action
   * - 5
     - CHECKER
     - the syndrome copies differ or a further check failed
     - retry
   * - 0
     - CLEAN
     - every syndrome is zero
     - write
   * - 1
     - CORRECTED
     - one nonzero row syndrome (lane k) and one nonzero column syndrome (pixel p) with the same value e
     - A[k][p] − e is written in place of A[k][p], then the tile is written
   * - 2
     - ROW_CHECK
     - one nonzero row syndrome and no nonzero column syndrome
     - write unchanged
   * - 3
     - COL_CHECK
     - no nonzero row syndrome and one nonzero column syndrome
     - write unchanged
   * - 4
     - UNCORR
     - any other pattern
     - retry
   * - 6
     - TIMEOUT
     - a progress bound was passed (see below); this kind appears only in the error log
     - end the layer as UNCORRECTABLE

A retry computes the tile again from the same weights and inputs. The verdict of the second attempt is handled like the first, except that a second CHECKER or UNCORR verdict ends the layer with code UNCORRECTABLE: ``fault_o`` rises, the tile is never written, and the layer ends through the clean abort. Two corrupted accumulators of lanes 0 to N − 1 in one tile always give at least two nonzero syndromes in one direction, so they are never corrected.

Progress bounds
~~~~~~~~~~~~~~~

Two bounds make sure that a control event lost inside the engine never leaves a layer running without end.

* Tile bound. The bound of a tile starts in the cycle after the feeder presents the last pixel of the tile's last pass to the array. When the feeder's report of that pixel is lost or names another bank, the bound starts instead in the cycle after the array reports the end of the tile, 2N + 3 cycles after that pixel. When no verdict of that tile has been taken ``TILE_VERDICT_MAX`` = 1024 cycles after the start, the bound is passed. A verdict taken in the cycle in which the count reaches 1024 is in time. Only a tile that has been issued to a bank and has had no verdict has a bound. A last pixel or tile end reported for a bank holding no such tile, for example after an upset of its bank flag, or for the later of two issued tiles while the earlier one has no bound, starts no bound. Like the stall bound, the tile bound is not kept while the layer is ending through the clean abort.
* Stall bound. While a layer runs and is not ending through the clean abort, the engine counts the consecutive cycles in which no pass starts, no verdict is taken, no AXI valid output or input is high and no AXI transaction is outstanding. When the count reaches ``LAYER_STALL_MAX`` = 4096, the bound is passed.

A fault-free layer never passes either bound, whatever the memory latency and backpressure. When a bound is passed, the layer ends through the clean abort with code UNCORRECTABLE: ``fault_o`` rises, an error-log entry of kind TIMEOUT is appended, and the tile in question is never written. The tile is not retried. A lost control event leaves the in-flight records of the units in a state that cannot be trusted for a second attempt, and only the clean abort brings every unit back to a known idle state. Every output byte written before the end is correct.

The stored accumulators are checked once more as the tile is written. Before a pixel is written, the sum of its N accumulators must equal its stored checksum-column value, and if it does not, neither that pixel nor any later pixel of the tile is written and the tile is handled like one with a CHECKER verdict (the drain re-check).

The output path after the drain re-check is checked as well. The bias, multiplier and shift of every channel carry a check code from the read beat that loads them to the requantization lane that takes them. Every value of a requantization lane (the biased accumulator, the product, the shifted and rounded quotient and the saturated byte) and every word of a RAW beat is checked against a residue code carried beside the datapath, which also binds each value to its pixel and channel. Every finished beat then carries a parity of each byte with its strobe and a copy of the beat's last flag through the write buffer to the AXI write data register, where it is checked as the beat is taken in and again in every cycle in which it is presented. A failure of any of these output checks is handled like a failed drain re-check: the tile is handled like one with a CHECKER verdict, so it is computed again, and a second failure ends the layer with code UNCORRECTABLE and ``fault_o``.

.. list-table::
   :header-rows: 1

   * - Where the failure is found
     - What reaches the bus
   * - a parameter, a requantization lane, a RAW word or a beat's strobes or flags, before the beat enters the write buffer
     - neither that beat nor any later beat of the tile enters the buffer, as for the drain re-check
   * - a buffered beat, as the AXI write data register takes it
     - the beat is sent with WSTRB all low, so it writes no byte, because its burst address has already been issued and AXI requires every beat of the burst. The other beats of the burst are sent as buffered
   * - the AXI write data register, while WVALID is high and the beat waits for WREADY
     - the beat is already on the bus and some of its bytes may be written. The tile fails all the same, and the retry writes it again. When the layer ends through the clean abort before that, for any cause, it ends UNCORRECTABLE with ``fault_o``, so no byte is written silently

A tile whose output check fails is written by its retry in full. A parameter load that loses the write of one of its beats never completes, so no tile of its k-group is drained, and the layer ends UNCORRECTABLE through the stall bound with a TIMEOUT entry. A stored parameter that is corrupted after its load fails every tile of its k-group drained later, the retry included, because a retry does not load the parameters again, and the layer ends UNCORRECTABLE. Every byte of the first attempt that reached memory is written again by the retry.

Error log
~~~~~~~~~

The error log is a FIFO of 16 entries. An entry is appended for every verdict other than CLEAN, for every verdict of a second attempt, CLEAN included, for every tile whose drain re-check or output check failed and for a passed progress bound, in the order in which they occur and before the layer's end is reported. An entry that arrives while the log holds 16 entries is dropped and counted in CNT_LOG_DROPPED, and IRQ_STATUS.LOG_OVERFLOW is set.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - LOG_ENTRY0
     - 15:0
     - layer ID
   * - LOG_ENTRY0
     - 28:16
     - channel, g·N + lane
   * - LOG_ENTRY1
     - 19:0
     - tile index in the layer
   * - LOG_ENTRY1
     - 27
     - set for a verdict of the second attempt
   * - LOG_ENTRY1
     - 30:28
     - verdict kind
   * - LOG_ENTRY2
     - 17:0
     - pixel index in the output plane, t·8N + p
   * - LOG_ENTRY3
     - 31:0
     - syndrome

The lane, pixel and syndrome fields depend on the kind. CLEAN gives lane 0, pixel 0 and syndrome 0. CORRECTED gives the corrected lane and pixel and the value e. ROW_CHECK gives the lane and its row syndrome with pixel 0. COL_CHECK gives lane 0 and the pixel with its column syndrome. UNCORR gives the lowest lane with a nonzero row syndrome and the lowest pixel with a nonzero column syndrome (each 0 when there is none) and the column syndrome of that pixel, or the row syndrome of that lane when no column syndrome is nonzero. CHECKER gives lane 0, pixel 0 and a syndrome whose bits name the failed checks: bit 0 the syndrome copies differ, bit 1 the weight checks, bit 2 the activation exit sums, bit 3 the sideband or pass-tag check. One upset seen by several checks sets several bits. A failed drain re-check gives an entry of kind CHECKER of its own, with lane 0, the first pixel that failed and syndrome bit 4. A failed output check gives the same entry with syndrome bit 6, and with pixel 0 when the failure was found after the beat entered the write buffer. When both fail in one tile, the entry has both bits and the first pixel that failed before the buffer. A failed check of the command processor's own records (a verdict for a bank whose tile is not the next to be decided, a bank state, the tile record of a bank, a retry or drain record or one of their pointers that fails its parity, a field of the validated layer configuration that fails its parity while the layer runs, copies of the loop nest or of a written-tile count that differ, or a DMA request whose address or length fails its parity at the AXI address channel) gives an entry of kind CHECKER with lane 0, pixel 0, tile 0 of k-group 0, the retry bit set and syndrome bit 5 alone, and ends the layer with code UNCORRECTABLE. When the record of a failed drain re-check fails its own check, this entry takes the place of the drain re-check's entry. The next tile to be decided is the earliest issued tile whose tile bound has started and that has had no verdict since. A verdict for a tile whose bound has not started, because neither the feeder's report of its last pixel nor the array's end of the tile was received, is therefore refused as well. The same holds for a verdict whose tile record fails its parity. A refused verdict gets no entry of its own, the CHECKER entry takes its place, and its tile is never written. TIMEOUT gives lane 0 and pixel 0, the tile index and retry bit of the tile whose bound was passed (for the stall bound, the oldest tile issued without a verdict, or tile 0 with the retry bit clear when there is none), and syndrome bit 0 for the tile bound or bit 1 for the stall bound.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - push while the queue holds 16 addresses, including a cycle in which the engine removes the head
     - PSLVERR, not queued
   * - W1C of an IRQ_STATUS bit in the cycle an event sets it
     - the bit stays set
   * - CTRL.ABORT while no layer runs, or while a layer is already aborting
     - ignored
   * - CTRL.ABORT in the cycle a layer ends, or later
     - ignored, the layer keeps its code
   * - CTRL.ABORT before a layer ends, with all its work done
     - the layer ends with code ABORTED, and every tile is written
   * - CTRL.FLUSH in the cycle the engine removes the head
     - the removed address runs, the rest are removed
   * - CTRL.RESUME while not halted
     - ignored
   * - CTRL.RESUME in the cycle a layer ends with a code other than OK
     - ignored, the queue halts
   * - CTRL.FAULT_CLR in the cycle a layer ends UNCORRECTABLE
     - ``fault_o`` stays high
   * - LOG_POP of an empty log
     - ignored, no error
   * - an entry arrives while the log holds 16 entries and LOG_POP is written in the same cycle
     - the oldest entry is removed and the new entry is dropped
   * - an entry arrives at an empty log
     - LOG_ENTRY0 to LOG_ENTRY3 show it from the next cycle
   * - a passed progress bound or a failed record check acted on in cycle H + 1 or H + 2, or a second failing verdict taken in cycle H or H + 1, where H is the handshake of an error response
     - the layer ends with code UNCORRECTABLE and ``fault_o`` rises, and LAYER_STATUS bits 10:8 and ERR_ADDR are not written
   * - the same causes acted on in cycle H + 3 or later
     - the layer ends with the code of the bus error, LAYER_STATUS bits 10:8 and ERR_ADDR are written for it, ``fault_o`` does not rise and no record-check entry is appended
   * - a second failure, a passed progress bound or a failed record check acted on in the access phase of CTRL.ABORT
     - the layer ends with code UNCORRECTABLE and ``fault_o`` rises
   * - an error response, CTRL.ABORT, a second failure, a passed progress bound or a failed record check while the layer is already ending through the clean abort
     - ignored, the layer keeps the code of the first cause and ``fault_o`` does not rise
   * - an error response whose handshake is in the cycle of the access phase of CTRL.ABORT, or one cycle before it
     - the layer ends with code ABORTED, and LAYER_STATUS bits 10:8 and ERR_ADDR are not written, because an error response is acted on two cycles after its handshake
   * - an error response whose handshake is two or more cycles before the access phase of CTRL.ABORT
     - the layer ends with the code of the bus error, and LAYER_STATUS bits 10:8 and ERR_ADDR are written for it
   * - a read error response and a write error response in the same cycle
     - the layer ends with the read error's code (RD_SLVERR or RD_DECERR), LAYER_STATUS bits 10:8 give the read client, and ERR_ADDR the start address of the read burst
   * - a DMA request whose address or length fails its parity, in any cycle of the layer
     - a request that fails before its valid is asserted is never presented. One that fails after it is presented completes on the bus with all its write beats, because AXI does not allow a request to be withdrawn. In both cases the layer ends with code UNCORRECTABLE through the clean abort with ``fault_o`` and the record-check entry, and a bus error of the same cycle is not reported
   * - a verdict that gives an error-log entry, taken in the cycle in which a failed drain re-check or output check of another tile is reported
     - both entries are appended, the verdict's entry first
   * - an output check of a tile fails while the layer is ending through the clean abort
     - no entry, no retry. The bursts already issued are completed with their buffered beats and checks, and a beat that fails as it is taken into the write data register is sent with WSTRB all low. A failure of the write data register while its beat is presented makes the layer end UNCORRECTABLE with ``fault_o``, as it does at any time in the layer
   * - an output check fails in a tile whose drain re-check also fails
     - one entry of kind CHECKER with syndrome bits 4 and 6, then one retry of the tile
   * - a clean abort, for any cause, in a layer in which the AXI write data register failed its check while its beat was presented, also after the tile's retry
     - the layer ends with code UNCORRECTABLE and ``fault_o`` rises, and LAYER_STATUS bits 10:8 and ERR_ADDR are not written. This outcome takes precedence over those of the other rows
   * - an output check fails in the second attempt of a tile
     - the layer ends with code UNCORRECTABLE and ``fault_o`` rises, like a second failed drain re-check

AXI master
----------

Bursts are INCR with a beat of N bytes (``axsize`` = log2 N), at most 16 beats, and never cross a 4 KiB boundary. Reads use ARID 0 for descriptors, 1 for parameters, 2 for weights and 3 for activations, and writes use AWID 0. At most 8 read bursts and 8 write bursts are outstanding. Read data of different IDs may interleave and is accepted in any order the AXI rules allow. ``axi_rready_o`` and ``axi_bready_o`` are high whenever the block is out of reset, except for local conflicts of at most 64 consecutive cycles. The engine reads only the descriptor, the parameter tables of the layer's k-groups, the weight blob and the words of the input pixels, so it never reads the gap between input rows or planes. A write address is issued only when all of its burst's data is ready. WVALID is never high before the AWVALID of its burst, and it is high in every cycle after AWVALID first rises until the burst's last beat is taken. A single upset of the control of the write channels neither adds, drops nor reshapes a burst or a beat, and AWVALID, AWLEN, WVALID and WLAST are held until their handshake. Every write beat of a tile's output carries strobes for its live channels only. RRESP and BRESP of OKAY or EXOKAY are success, SLVERR and DECERR end the layer. The order of bursts between IDs and between reads and writes is free, except that a layer starts its reads only after the previous layer's last write response.

Utilization
-----------

MAC utilization of a layer is ``H_OUT · W_OUT · K · C · R² / (N² · LAYER_CYCLES)``.
