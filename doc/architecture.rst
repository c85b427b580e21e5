Manteo-NPU architecture
=======================

Manteo-NPU computes one INT8 convolution layer at a time on an N × N weight-stationary MAC array (N = 32 in the product) with INT32 accumulation. Every output tile is checked with row and column checksums taken modulo 2^32 on the accumulators before requantization, where the checksum identity is exact. A tile with one bad accumulator is corrected before it leaves, a tile that cannot be corrected is computed once more, and a second failure ends the layer as uncorrectable and raises ``fault_o``. What software and the interconnect see is specified in the interface specification (``doc/interface.rst``). This manual describes how the block is built and what each unit promises its neighbours.

The block has one clock (``clk_i``) and one active-low asynchronous reset (``rst_ni``), released synchronously by ``mnt_rst_sync``. Every unit takes the synchronized reset. There is no clock-domain crossing.

Parameters
----------

The RTL is written once for a parameter ``N`` and is built at N = 32 (the product) and N = 8 (the reduced build used for fault simulation and reduced-size layout). Every derived size is a localparam in ``rtl/include/mnt_params.vh``, which is included inside each module that has the parameter ``N``. Register offsets, descriptor fields, status codes and verdict kinds are in ``rtl/include/mnt_regs.vh``, which the testbench includes as well.

.. list-table::
   :header-rows: 1

   * - Name
     - Rule
     - N = 32
     - N = 8
   * - Tile
     - 8N pixels × N channels
     - 256 × 32
     - 64 × 8
   * - Word, weight row, AXI beat
     - 8N bits
     - 256
     - 64
   * - Data psum at the array output (``PSUM_W``)
     - 16 + log2 N
     - 21
     - 19
   * - Checksum filter entry (``FILT_W``)
     - 8 + log2 N
     - 13
     - 11
   * - Checksum psum (``CSUM_W``)
     - 16 + 2 log2 N
     - 26
     - 22
   * - Input sum (``ISUM_W``)
     - 8 + log2 8N
     - 16
     - 14
   * - Pass total of the input sums (``ISUM_TOTAL_W``)
     - 8 + log2 8N + log2 N
     - 21
     - 17
   * - Scratchpad
     - ``SP_WORDS`` words in 8 banks
     - 8,192
     - 2,048
   * - Activation landing buffer
     - 2 banks × 256 words × 8N bits
     - 2 banks × 256 words × 256 bits
     - 2 banks × 256 words × 64 bits
   * - Weight store
     - 64 slots of N rows
     - 64 KiB
     - 4 KiB

The contract between the units rests on the constants below, also in ``rtl/include/mnt_params.vh``. Latencies are in clock cycles.

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``ARR_SH_LAT``
     - 2
     - a shadow row presented in cycle T is in the cells from cycle T + 3
   * - ``ARR_OUT_LAT``
     - N + 2
     - array input of pixel p to the psum of column 0
   * - ``ARR_SWAP_GUARD``
     - N + 1
     - pass start to the earliest shadow row 0 of the next pass
   * - ``PASS_MIN_PERIOD``
     - 16
     - shortest distance between two pass starts
   * - ``ACC_RMW_MAX``
     - 12
     - longest read-modify-write of an accumulator lane
   * - ``ISUM_MAX_LAT``
     - N + 4
     - last pixel of a pass to its input sums
   * - ``RCK_MAX_LAT``
     - N + 16
     - last input sums of a tile to its row reference
   * - ``LAST_OVERLAP_MIN``
     - N + 64
     - shortest last pass that may start while the previous tile waits for its verdict (about N + 27 is needed)
   * - ``ACC_RD_LAT``
     - 2
     - bank read to read data during a drain
   * - ``VERDICT_MAX_LAT``
     - 48
     - last accumulation of a tile to its verdict
   * - ``TILE_VERDICT_MAX``
     - 1024
     - tile bound
   * - ``LAYER_STALL_MAX``
     - 4096
     - stall bound
   * - ``ABORT_IDLE_MAX``
     - 1024
     - later of the abort's rise and ``dma_idle`` to every other unit idle

Dataflow
--------

A layer is split into k-groups of N output channels and into tiles of 8N consecutive output pixels in raster order. The reduction of a tile is split into passes. One pass is one kernel tap (ky, kx) times one group of N input channels, so a tile takes ``P = CG · R²`` passes, in the order ky, kx, then channel group. The loop nest runs k-groups in the outer loop and tiles in the inner loop, so a k-group's weights stay resident while every tile uses them.

During a pass the feeder reads one scratchpad word per pixel, replaces padding and channels at or above C with zero, and drives byte r into array row r. Cell (r, k) holds weight w[r][k], multiplies in one stage and adds the partial sum from the cell above in the next. Column N holds the checksum filter ``wsum[r] = Σk w[r][k]``. The accumulator adds each column's output into its bank, lane by lane, and on a tile's last pass the final values also go to the two syndrome copies.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Command processor
     - ``mnt_cmd``
     - APB registers, descriptor queue, descriptor fetch and validation, loop nest, bank allocation, retry, progress bounds, layer status, interrupt, fault output, error log, counters
   * - DMA
     - ``mnt_dma``
     - AXI4 master with four read clients and one write client, bursts split at 16 beats and 4 KiB, error capture
   * - Activation feeder
     - ``mnt_act``
     - input load into the scratchpad, resident-row count, im2col walk, padding and channel zeroing, skew, input sums
   * - Weight loader
     - ``mnt_wgt``
     - weight store, checksum filter built twice, shadow-weight load with a read-time row check, row reads for the row checker
   * - MAC array
     - ``mnt_array``
     - N × N cells and the checksum column, weight swap with the data, exit check, pass record, sideband and pass-tag checks
   * - Row checker
     - ``mnt_rck``
     - N lanes that dot each output channel's weights with the input sums, accumulated over the tile
   * - Accumulator and ABFT
     - ``mnt_acc``
     - two banks of N + 1 lanes × 8N words, read-modify-write, syndromes in two copies, verdict, correction in place
   * - Output stage
     - ``mnt_out``
     - parameter load, re-check of the column identity of every drained pixel, requantization or raw INT32, output addressing and write bursts

Check and duplicated logic sits in modules of its own so that synthesis can count its cells: the checksum column, the row checker, the input sums, the exit check, the array's pass record, both filter builders, the read-time row check and the load position check, both syndrome copies with the verdict compare, the command processor's second copy of the loop nest with its compare and the second written-tile counts (``mnt_cmd_nest_par``), the parity of its bank states and tile records (``mnt_cmd_bank_par``), of its retry and drain records (``mnt_cmd_pq_par``) and of the layer configuration with the check's enable (``mnt_cmd_cfg_par``), its verdict acceptance (``mnt_cmd_accept``), the output stage's re-check of every drained pixel, its residue codes and checks of the parameters, the lanes and the finished beats and its tile tracker for write data failures, the DMA's request parity, its write data check, and the second and third copies of the voted registers of the DMA's write side and of the output stage's write path.

Naming
------

Modules are prefixed ``mnt_``. A signal between units is named ``<source>_<destination>_<name>``, ports end in ``_i`` or ``_o``, pipeline stage registers end in ``_s1``, ``_s2`` and so on, and other state registers end in ``_q``. Every control register has the active-low asynchronous reset, and no logic depends on the initial contents of a memory.

Unit interfaces
---------------

A cycle number below names the clock cycle in which a value is presented on a port. The value is captured at the rising edge that ends that cycle. A valid/ready pair transfers in every cycle in which both are high, and a valid that has risen is held with its payload until the transfer, except at the ports that ``cmd_abort`` releases (see Layer control).

Layer control
~~~~~~~~~~~~~

``mnt_cmd`` drives the layer configuration (``cmd_cfg_*``) from a validated descriptor. It is stable from the cycle in which ``cmd_layer_start`` pulses until the next pulse. ``cmd_cfg_r`` is the kernel size R (1, 3, 5 or 7), ``cmd_cfg_cg`` and ``cmd_cfg_kg`` are ``ceil(C/N)`` and ``ceil(K/N)``, ``cmd_cfg_passes`` is P and ``cmd_cfg_tiles`` is the number of tiles per k-group, ``ceil(H_out · W_out / 8N)``.

``cmd_abort`` is a level. It rises when a layer must end early (bus error, software abort, uncorrectable tile) and falls in the cycle in which the layer ends. While it is high every unit issues no new request, drops its queued work, discards read data and reports idle once nothing it started is still in flight. A unit does not wait for read data under abort, because the DMA drops requests it has not issued and its own idle covers the bursts still on the bus. A receiver that takes and drops every request while ``cmd_abort`` is high lets its sender withdraw or change a waiting request from the abort's first cycle on. These are the DMA's read and write request ports, the output stage's parameter load and drain ports and the accumulator's row reference port. The weight loader withdraws its DMA request in that cycle, and the write beats on ``out_dma_wd`` are still held, because the DMA pulls the beats of issued bursts under abort. Every unit drives an ``*_idle`` level that is high when it holds no work of the current layer. The layer ends when every tile is written and every unit is idle, or, under abort, when every unit is idle.

``cmd_layer_start`` never pulses in a cycle in which ``cmd_abort`` is high or the layer ends, so no unit has to order a start against an abort or an end. An abort raised in the last cycle of the descriptor's validation is taken in place of the start, and the layer then ends without a start pulse and without a new configuration.

Progress bounds
~~~~~~~~~~~~~~~

The command processor keeps the two progress bounds of the interface specification in ``mnt_cmd_bound``. The feeder pulses ``act_cmd_tile_fed`` with the bank (``act_cmd_tile_fed_bank``) in the cycle in which it presents the last pixel of a tile's last pass, for a first attempt and for a retry alike. The pulse arms the tile bound of that bank only while the bank table holds the bank as being fed and no verdict has been taken for it, neither in that cycle nor in the cycle before, when the table still holds the decided bank. A verdict taken for the bank disarms the bound, and so does the bank leaving that state. A flipped bank flag of the feeder therefore cannot arm the bound of a tile that has had its verdict, and a TIMEOUT entry of the tile bound always names a tile without a verdict, which is never drained. A pulse for a bank that is not being fed is dropped.

The array's tile end (``arr_acc_end_valid`` with ``arr_acc_end_bank``) arms the bound as well, but only a bound that is not armed yet, under the same conditions. The array takes the end and its bank from its own record of the pass, which counts the passes itself and which an upset of the feeder's flags does not reach. In a sound tile the end follows the feeder's pulse by 2N + 3 cycles, so the bound starts at the pulse as before. When the pulse is lost or names the other bank, the bound starts at the array's end instead, and the tile's verdict is taken like any other: a CLEAN tile is written, and a CHECKER or UNCORR verdict is retried. Tiles end in the order in which they were issued, so neither source arms the bound of the newer of two tiles being fed while the older one is still waiting for its end. A pulse that names the newer tile's bank in place of the older one therefore arms nothing, and the newer tile's bound does not start early. The order is that of the issue (``last_issue_q`` of ``mnt_cmd_bank``), which no report can change. When the tile that the feeder was finishing then gets no verdict, the stall bound ends the layer and its entry names that tile as the oldest one being fed. The stall bound counts from the cycle in which the descriptor address leaves the queue. Its count restarts in every cycle in which a pass starts (``act_wgt_pass_start``), a verdict is taken, an AXI valid (AR, R, AW, W or B) is high or ``dma_idle`` is low. Both bounds are cleared while the layer aborts, because the clean abort then ends the layer by itself.

A passed bound fails the layer like a second failing verdict, so the clean abort starts in the next cycle with code UNCORRECTABLE and ``fault_o`` rises. The TIMEOUT entry is appended in the first cycle in which no verdict or drain-fault entry is pushed, and the layer end waits for it. The entry takes the tile index, k-group and retry bit from the bank table: the bank whose bound was passed, or for the stall bound the bank that was given its tile first among those still being fed. The tile is never drained, because a drain is issued only outside an abort.

Neither bound is reached by a fault-free layer, for these reasons (numbers at N = 32).

* Tile bound. After the last pixel of a tile, the array ends the tile ``ARR_OUT_LAT`` + N + 1 = 67 cycles later. The input sums reach the row checker within ``ISUM_MAX_LAT`` = 36 cycles, the row checker may still hold the previous pass for up to ``RCK_MAX_LAT`` = 48 cycles, and the row reference follows within another 48. The weight loader serves row-checker reads ahead of its commits, so no weight load on the bus can delay them, and a shadow load delays them by at most N cycles. The verdict follows within ``VERDICT_MAX_LAT`` = 48 cycles, plus one more such time when the other bank's verdict is being decided, and the command processor takes a verdict in every cycle except the one after a drain fault. The sum is below 300 cycles, well under ``TILE_VERDICT_MAX`` = 1024, and none of it waits on the bus.
* Stall bound. Every wait that is not on the bus is short. Descriptor validation takes ``PIX_W`` + 2 cycles. A weight load ends with the filter build and commit of at most two bursts in the landing buffer, under 64 cycles. A pass starts N + ``ARR_SH_LAT`` + 1 cycles after its weight request at most, unless its scratchpad rows or the previous verdict are awaited, and the rows are on the bus. Two pass starts of a tile are at most one pass of 8N pixels plus a shadow load apart, and a tile's last pass waits at most for the previous tile's verdict, which the tile bound above limits to 300 cycles. The output stage presents a write burst once 16 beats are buffered, and the layer's last write response ends the layer within a few cycles. The longest such stretch is below 700 cycles, under ``LAYER_STALL_MAX`` = 4096.

Measured in simulation, the largest counts were 77 (tile) and 255 (stall) for the 3 × 3 layer of ``top_util_3x3s1_n32``, and 29 and 73 for the random layers of ``top_random_n8``.

The clean abort must end even when a single upset has corrupted a unit's control state. Under ``cmd_abort`` every unit other than the DMA therefore reports idle no later than ``ABORT_IDLE_MAX`` cycles after the later of the abort's rise and ``dma_idle``, whatever its records, counters and flags hold. No idle report depends on a count or a record that an upset can leave non-zero: once the unit's pipelines are empty of issued work, its in-flight records are cleared.

The command processor itself ends an aborted layer once every unit reports idle and its own verdict and completion stages are empty, which takes at most 3 cycles after the last verdict or drain completion. No record of the scheduler enters that condition. An upset of the scheduler's records can stop the issue of work, but can neither end a layer early nor let a tile be computed with weights of another k-group.

* A bank left owned or a written-tile count that never reaches its k-group's tile count stops new jobs, drains or releases, and the stall bound then ends the layer as UNCORRECTABLE.
* The layer is done only when every tile has been issued and the bank table, the drain records and the retry records are empty. A k-group is released only after all of its tiles have been issued. A count that runs ahead therefore delays the end instead of leaving a tile unwritten.
* A retry job is issued only while its k-group is resident, which a fault-free retry always is. A corrupted retry record therefore stalls the layer instead of computing a tile with the weights of another k-group.

Verdicts and record checks
~~~~~~~~~~~~~~~~~~~~~~~~~~

The accumulator decides tiles in the order in which they were fed, so the next verdict always belongs to the oldest tile whose last pixel has been fed. The command processor takes a verdict for a bank only when these three conditions hold in the cycle in which it is presented:

* the bank's tile bound is armed, so the feeder or the array has reported the tile's end and no verdict has been taken for it since,
* the bank's tile was issued before the other bank's, when the other bank is being fed and its tile bound is armed as well,
* the bank table holds the bank as being fed.

Any other verdict is never acted on. It frees no bank, starts no drain and pushes no retry, and it ends the layer through the clean abort with code UNCORRECTABLE. An upset of the verdict's bank bit therefore cannot drain a tile that is still being fed, and the tile that the verdict was meant for is never written either. Under an abort every verdict is dropped as before.

The command processor also checks its own records in every cycle, and each of the following failures ends the layer in the same way:

* The bank state of each bank carries a parity bit. A bank whose state fails its parity is neither free, fed nor ready to drain, so a flipped state can neither start a job in a bank that is still owned nor start a drain.
* A kept verdict waiting for the drain register, and the drain job itself, must name a bank whose state is waiting for its drain. A drain is issued only from that state.
* The tile record of each bank (k-group, tile index, origin, pixel count, and the second-attempt and non-clean flags) carries a parity bit. The bit is set at the issue of the job and updated when a kept verdict sets the non-clean flag. The record is checked at the verdict and in every cycle in which the kept verdict waits for the drain register, and a verdict whose record fails is refused. An upset of a recorded origin or index therefore never places a tile elsewhere, and a flipped flag can neither change a retry bit or CNT_CORRECTED nor give a tile a third attempt.
* Every entry of the drain records and of the retry records in ``mnt_cmd_retry``, two instances of one queue (``mnt_cmd_pq``), is stored with a parity bit, and each of their write and read pointers and counts has a parity bit of its own. The flag that marks a retry as read ahead into the head register is kept twice. A stale entry still has good parity, which is why the pointers are checked apart from the entries. The pointers and the head flag are checked in every cycle, a retry entry while it is the head and a drain entry in the cycle after its read. A head that fails is never offered for issue, and a drain entry that fails is neither logged nor retried on its own. A flipped pointer or entry therefore can neither duplicate a retried tile nor lose one.
* The validated layer configuration (every ``cmd_cfg_*`` field and the derived slot split, tile count, last-tile pixels and tile step of ``mnt_cmd_desc``) is written with 12 parity bits, one for each of the eight addresses and one for each of the groups kernel and mode, channels and passes, sizes, and tile loop, and the layer number that LAYER_STATUS and the error log report has one more. All 13 are checked one cycle behind in every cycle from the layer's start pulse to its end. A layer number that fails its parity is replaced by the configuration's copy of it, so LAYER_STATUS and the record check's entry still name the layer. The check's enable is kept in two registers, both set by the start pulse and cleared at the layer end and at the next descriptor fetch, and the check runs while either is set, so one upset cannot switch it off. Two copies that differ while the descriptor unit holds a running layer fail the check like a field. A copy set by an upset between layers is cleared at the next fetch before the layer number is rewritten, so it reports nothing.
* The loop nest (k-group, tile, layer tile index and origin) is kept twice in ``mnt_cmd_nest``, and both copies are compared in every cycle. The written-tile count of each k-group is also kept twice. A skipped or repeated tile index and a wrong origin are therefore caught before the job they name can be drained, and a k-group is released only when its written count reaches its tile count. The layer ends OK only after ``cmd_cfg_kg`` k-groups have been released.

Only the first of these failures in a layer is reported. It raises the same failure as a second failing verdict, so the abort starts in the next cycle and ``fault_o`` rises, and it appends one error-log entry in the first cycle in which no verdict or drain-fault entry is pushed. The entry has kind CHECKER, lane 0, pixel 0, tile 0 of k-group 0, the retry bit set and syndrome bit 5 alone. A layer with one of these failures is not retried, because the failing record may belong to any tile in flight.

DMA clients
~~~~~~~~~~~

The DMA has four read clients (descriptor from ``mnt_cmd``, parameters from ``mnt_out``, weights from ``mnt_wgt``, activations from ``mnt_act``) and one write client (``mnt_out``).

A read request carries a beat-aligned byte address and ``len``, the number of beats minus one (0 to 15). The DMA splits a request that crosses a 4 KiB boundary into two bursts. A client requests only what it has room for: the beats of every request it has made and not yet received must fit its buffer, because read data has no ready. Read data returns on the shared ``dma_rd_data``, ``dma_rd_last`` and ``dma_rd_err`` with the client's own valid. ``dma_rd_last`` marks the last beat of a client request, ``dma_rd_err`` marks a beat whose response was SLVERR or DECERR, and one client's beats return in the order of its requests. Each client has its own ARID (``CLIENT_*`` in the parameter file), and beats of different clients may interleave.

The write path has one beat buffer, which is in the output stage. A write request carries the address and ``len``. The output stage presents a request only when every beat of it is in its buffer and has passed the drain re-check, and from the cycle after the request is taken until the DMA has taken the request's last beat it holds ``out_dma_wd_valid`` high with the next owed beat, in request order, with ``last`` on the final beat of each request, one strobe bit per byte and the beat's code on ``out_dma_wd_code``. The write data port carries no other beat. The DMA therefore keeps no beats of its own. It issues the AXI write address of a burst as soon as the request is split and a write slot is free, pulls each beat from the write data port in the cycle it loads it into its W register, and keeps WVALID high until the burst's last beat has been sent, so WVALID follows AWVALID without waiting on the engine. ``dma_out_wr_done`` pulses once per write request, in request order, when all of its write responses have arrived.

The first SLVERR or DECERR response is reported on ``dma_cmd_err_*`` with the status code, the client (``CLIENT_WRITE`` for a write response) and the burst's start address. A read error goes to the report port first, and a write error waits at the head of the two-entry response queue while read errors are reported. A write error that has waited 32 cycles takes the report port, and the read error of that cycle is not reported, because an earlier read error already was. BREADY is therefore never low for longer than the interface specification allows. Under abort the DMA issues no new address and accepts and drops requests. Write bursts already issued still pull and send their beats, and once they have, every further beat on the write data port is accepted and dropped. The DMA completes every outstanding burst (read beats are still delivered with their valid) and is idle when nothing is outstanding. The output stage keeps offering owed beats until the last one is taken, so the abort is released only when both are idle. The DMA keeps at most 8 reads and 8 writes outstanding. Under abort ``dma_rd_last`` and ``dma_out_wr_done`` are not given for a request of which only a part was issued, so a client relies on ``dma_idle`` and not on them. Every read beat with an error response is reported, except one that meets a write error at the end of its wait, and the command processor keeps the first.

Every request carries a parity bit over its beat address and ``len`` from the client port through the holding registers, the split register, the address skid and the write queue. For reads the parity also covers the client index that becomes ARID. The parity of each part of a split is derived from the parity of the whole request, so a flipped field before the split still shows at the bus. The parity is checked as a burst enters the address register and again in every cycle that the register is valid. The write client forms its parity as the request enters its own request queue, where the walk check has just compared the address, and presents it on ``out_dma_wr_par`` with the request. The DMA takes this bit and does not form its own, so an upset in the write buffer's request queue or presented request registers also fails the check.

A burst that fails as it enters the register is hidden. ARVALID (AWVALID) stays low for it, the DMA issues nothing more on that channel, and under abort the burst is dropped. A hidden write burst sends no beat, and under abort its entry is removed from the queue. A burst that fails after its valid has been asserted stays presented, unchanged, until its handshake, and a write burst sends all its beats, because AXI does not allow a request to be withdrawn and the slave may already hold W beats of it. ARVALID and AWVALID are driven from flops, so a bit that flips in the address register during the first cycle of a burst reaches the bus and is handled as a failure after presentation. In both cases the failure is reported once on ``dma_cmd_err_*`` with the internal code ``CODE_REQ_CHECK`` and the client, ahead of any bus error of that cycle, and the command processor treats it as a failed check of its own records. The layer therefore ends UNCORRECTABLE with ``fault_o``, so a write to a wrong address is never silent.

The code of a write beat has N + 1 bits. Bit i is the even parity of byte i with its strobe, and bit N is a copy of ``last``. ``mnt_dma_wd_check`` checks it twice.

* As the W register takes a beat, the parity of every byte with its strobe must match, and the copy of last must equal the beat's ``last``. In the final part of a request the copy of last must also equal the WLAST that is loaded with the beat, so it is set on the last beat of the request and on no other. WLAST also ends the first part of a request split at 4 KiB, where the copy of last is 0 on every beat, so in the first part the copy is compared with 0 and not with WLAST. A beat that fails is loaded with WSTRB all low and sent like any other beat, because its burst address is already issued, and ``dma_out_wd_in_bad`` pulses in the cycle of the take.
* While WVALID is high, the W register with the code taken into it is checked in every cycle. The byte parities must match, and the copy of last is compared with WLAST in the final part of a request and with 0 in the first part of a split, as at the take. The beat also fails when the copies of WVALID, WLAST or the send count disagree (see below). The first failure of a beat pulses ``dma_out_wd_reg_bad`` once. The beat is already on the bus, so some of its bytes may be written, and the failed tile is written again by its retry. A beat that failed as it was taken is not checked again.

Both flags are combinational from the port and the registers. Under abort the beats of bursts already issued are checked in the same way, and the beats that are taken only to be dropped are not checked.

The write side keeps every register that decides whether a burst or a beat is presented, how long a burst is or where WLAST falls in three copies, and uses their majority vote (``mnt_dma_vote``). These are the four queue pointers, the length of every queue entry, the valid flag of the split register, AWVALID and its hide flag, the AW length, WVALID, WLAST and the count of beats sent in the burst. A check of a single register can only report an upset of these, and by then the slave has already framed its bursts by the wrong WVALID, WLAST or AWVALID, so the beats of later bursts land at other addresses and pass every check. Each copy is loaded at every edge with the next value formed from the votes, so a flipped copy is outvoted at once and rewritten at the next edge, and upsets of one register in different cycles do not add up. A single upset of a copy therefore leaves the bus unchanged: no burst or beat is added or dropped, WLAST stays on the last beat of every burst, and valid and payload are held until ready.

When the copies of WVALID, WLAST or the send count disagree while a beat is presented, the beat fails its register check, so its tile is retried although nothing wrong reached the bus. A disagreement of these three while WVALID is low, and any disagreement of the other voted registers, is not reported, because nothing on the bus depends on the outvoted copy. The data, strobe, address, parity and response registers are single, and an upset there is found by the code and parity checks above.

Weight and parameter loads
~~~~~~~~~~~~~~~~~~~~~~~~~~

``cmd_wgt_load`` (k-group g, first slot s) makes the weight loader fetch the P slots of k-group g from ``WGT_BASE + g · P · N²`` into slots s to s + P − 1 modulo 64, build both filter copies, and pulse ``wgt_cmd_load_done``. With P ≤ 32 k-group g uses first slot 32 · (g mod 2), so the next k-group loads while the current one runs. With P > 32 every k-group uses first slot 0 and loads only after the previous one is released. ``cmd_out_param`` (k-group g) makes the output stage fetch the 9 parameter beats of k-group g into buffer g mod 2 and pulse ``out_cmd_param_done``. No parameters are loaded for a raw INT32 layer. A k-group is resident when both have completed.

The weight loader trusts none of its position counters alone, because a row fetched from the wrong address or stored in the wrong place gets a matching filter entry and passes every later check. ``mnt_wgt_poschk`` keeps its own copy of the command's first slot and k-group and computes the load's end address with its own multiplier. In every cycle of a load's run state it compares the request address, plus the bytes still to be requested, with that end address, and it compares every commit position, plus the beats still to be committed, with the end slot. The end address is held in 33 bits, so a weight blob that ends exactly at 2^32 is bounded like any other, and the request end is compared with its lower 32 bits. A request is offered to the DMA only while its address is beat-aligned and lies in the load's own part of the weight blob, from its own start address up to the end address, and while its length fits between the address and the end address. An upset of the request address, the request count, the k-group or the offset therefore never reads other memory. A request held back this way counts as a disagreement, and so does a count flipped to zero, which stops the requests of the load. It also counts the beats in the landing buffer twice (reservations less the beats owed, and the write pointer less the commit pointer) and the beats in the filter builders twice (feed pointer less commit pointer, and the stage valid flags), and it checks that the landing half selected for the first builder stage is that of the beat before the feed pointer.

A commit whose slot register lies outside the load's own slots (s to s + P − 1 modulo 64) writes neither the weight store nor the filter store. The compare is made on the register that addresses the stores, in the cycle of the write, so a misplaced commit never changes a slot that a running tile reads. Any disagreement of the position check, a blocked commit included, pulses ``wgt_acc_fault`` for both banks, one bank in the cycle after the disagreement and the other one cycle later, so the tiles in flight end with the verdict CHECKER and are retried. The disagreement also keeps the load from reporting done. A load that has ended without its done holds ``wgt_cmd_load_ready`` low until the layer aborts, because the command processor would otherwise take the next load's done as that of the failed load. The k-group therefore never becomes resident, and the layer ends as UNCORRECTABLE, on a second CHECKER verdict while the disagreement lasts or otherwise through the stall bound. The load state leaves idle only while a command is open, rows are committed only in the run state, and ``wgt_cmd_load_done`` is given only for an open command from the idle state.

The parameter load reports done only when the codes of all 9 beats have been written (see Output checks). Like the weight loader, a parameter load that ends without its done holds ``out_cmd_param_ready`` low until the layer aborts, so the k-group never becomes resident and the layer ends as UNCORRECTABLE through the stall bound. No load is taken in the cycle of a done, so the next load cannot start before the beats of the last one have been checked.

Tile jobs
~~~~~~~~~

A tile job from ``mnt_cmd`` to ``mnt_act`` carries the k-group, the first slot of that k-group, the tile origin (oy, ox), the pixel count (1 to 8N), the bank and a retry flag. The command processor issues a job only into a free bank and only when its k-group is resident, and a pending retry takes the next free bank ahead of any new tile.

The feeder runs the P passes of a job in order. Pass j uses slot ``(first slot + j) mod 64``. It walks the job's pixels in raster order from the origin, wrapping at ``W_out``.

Pass handshake and shadow load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before each pass the feeder requests the pass's slot from the weight loader (``act_wgt_req``, valid/ready, with the slot, the bank and a two-bit pass tag that counts passes modulo 4 from reset, not from the layer start, so that the first pass of a layer never repeats the tag of the pass before it). The weight loader reads the slot's N rows and presents them to the array on ``wgt_arr_sh_*``, row r in cycle Ts + r, without a gap once row 0 has been presented. A row presented in cycle T is in the cells' shadow registers from cycle T + ``ARR_SH_LAT`` + 1 on. Each row carries its checksum-filter entry and the request's pass tag.

``wgt_act_shadow_ready`` rises when the pass may start, no earlier than cycle Ts + ``ARR_SH_LAT`` + 1. The feeder starts the pass by pulsing ``act_wgt_pass_start`` in cycle T0, and ``wgt_act_shadow_ready`` falls in the next cycle. The weight loader may accept the next request after that pulse, but presents the next slot's row 0 no earlier than cycle T0 + ``ARR_SWAP_GUARD``, when every cell of row 0 has copied its shadow weight. Because rows are written one per cycle on both sides, row r of the shadow is always written after row r has swapped and before the next pass reaches it.

Every row read for the shadow load is summed again and compared with both stored filter copies. A mismatch pulses ``wgt_acc_fault`` with the request's bank.

Activations into the array
~~~~~~~~~~~~~~~~~~~~~~~~~~

With T0 the cycle of ``act_wgt_pass_start``, the feeder presents the byte of row r for pass pixel p in cycle T0 + p + r on ``act_arr_data[8r+7:8r]``, and the sideband for pixel p in cycle T0 + p: ``valid``, ``pass_first`` (pixel 0 only), ``tile_first`` (every pixel of the tile's first pass), ``tile_last`` (every pixel of the tile's last pass), ``bank``, ``pixel`` and the pass tag. A pass presents its L pixels in consecutive cycles. In a cycle without a valid pixel the sideband valid is low and the bytes are zero. The array never stalls.

Cell (r, k) copies its shadow weight into its active weight at the end of cycle T0 + r + k, so pixel 0 of the pass is the first to use it. Column k presents pixel p's psum in cycle T0 + p + ``ARR_OUT_LAT`` + k on ``arr_acc_psum[k]``, and the checksum column presents its psum in cycle T0 + p + ``ARR_OUT_LAT`` + N on ``arr_acc_csum``. The array's output sideband is in lane 0 timing (cycle T0 + p + ``ARR_OUT_LAT``), and the accumulator moves it one lane per cycle.

The sideband travels through the array in a delay line next to the data. The array also keeps its own record of every pass, taken at its input, and uses it wherever a lost flag would do lasting harm. The record has two parts:

* A record entry per pass, written at the pass's first pixel into one of a few entries in turn. It holds the bank and the tile-first and tile-last flags that the pass should carry by the sequence check below, a drop bit, the pass tag and a parity bit, the bank and the two flags once more as the second copy of the sequence check gives them, and the index and lap of the write pointer it was written for.
* A second delay line, in which every pixel carries its valid and pass-first flags, the index and lap of its pass's entry and a parity bit over them. A pixel therefore finds its own entry without a read pointer.

The record is taken from the feeder's own sideband, so it cannot see an upset of the feeder's flags. The array therefore checks the sequence of passes at its input against its own count of the open tile, which it keeps with the tile's bank under a parity bit and clears at a layer start. At every pass start it expects the following:

* The pass is a tile's first pass exactly when no tile is open.
* A pass that is not a tile's first pass has the bank of the tile's first pass.
* The pass is the tile's last pass exactly when it is pass ``cmd_cfg_passes`` of the tile.
* A tile's first pass names a bank that the command processor lists as fed (``cmd_arr_bank_feed``, from the job's issue until its verdict has been taken) and in which no tile has started since the bank was last not fed.

A pass that breaks one of these rules, and every later pass of a tile whose first pass named a bank it may not use, has its drop bit set. Its values never leave the array, and a sideband fault of both banks is reported in the cycle after its first pixel. The count advances as the sequence requires and not as the flags claim, so one wrong flag costs only its own pass and the tile still ends on its pass P, with its own bank. A pass that should start a tile but does not claim to leaves the count closed, so the count realigns at the next tile's first pass. A parity failure of the count is treated as a closed count, and the pass that finds it is dropped and reported. A retried tile is fed like any other tile, with its own first and last passes.

The sequence check is built twice. The second copy counts the passes left in the tile down from ``cmd_cfg_passes`` and keeps its own record of the fed and used banks. It is a module of its own (``mnt_array_seq``) that forms its own pass start and decodes ``cmd_cfg_passes`` and ``cmd_layer_start`` by itself, because synthesis keeps the hierarchy and therefore cannot share an input gate between the two copies. A record entry is sound only when its parity holds and both copies gave it the same bank and flags. A pass on which the copies differ is also reported as a sideband fault of the bank it carries at the array input, which is the bank its dropped pixels are charged to, and the second copy closes its count on that pass so that it opens again at the next first pass. An upset of the second copy therefore fails only the tile that is open, and the tile in the other bank is not touched. A permanent fault in either copy, its count or its bank ownership therefore makes the records of the passes it changes unsound. Their values are dropped and reported, and their tile ends are taken from the travelling sideband, which such a fault cannot reach. Entries are reset to a pair that differs, so an entry that has never been written is not trusted.

A single upset can corrupt the record or the travelling sideband, never both. A record that is not sound never lets a value through: at the output its pixels are dropped. Where the record only decides a tile end, the bank that a fault is charged to or the bank and pass-first flag of the checksum lane, the travelling sideband is used in its place. Either case is reported as a sideband fault.

* At the output, a pixel is presented only when its valid, pass-first, tile-first and tile-last flags and its bank agree with a sound record, the record's drop bit is clear and the bank is fed. Any other pixel is dropped (``arr_acc_valid`` stays low in its cycle) and reported on ``arr_acc_fault`` as a sideband fault. A record whose parity holds but whose two copies differ therefore drops its pixels even when they agree with both copies. A value therefore never reaches a bank that its pass does not own, and a lost or added pass-first flag cannot join a pass to its neighbour in the accumulator.
* Every pixel presented at the output carries the tile flags of its record. The data lanes take their row-sum snapshot on the tile-last flag, and the snapshot of the tile in the other bank may not have been read yet. A tile-last flag raised ahead of the output on a pass that is not the tile's last would overwrite that snapshot in every data lane and fail the other tile's row check. Such a pixel is therefore dropped and reported as a sideband fault of its own tile.
* Behind the checksum cell of the last row (cycle T0 + p + ``ARR_OUT_LAT`` + N), the whole travelling sideband is compared with the record, and every difference or parity failure is reported in the same way.
* The checksum lane's bank (``arr_acc_ck_bank``) is the bank of the pixel's record while the record is sound, and the travelling bank otherwise. It is the bank to which the check point charges a fault of that pixel. A bank bit that flips in the line between the head and the check point is therefore reported as a sideband fault of the pixel's own tile, and the checksum word still goes into that tile's bank. Taken from the travelling sideband, the word would go into the other bank and fail the drain re-check of a tile that may already have its verdict.
* The checksum lane's pass-first flag (``arr_acc_ck_pass_first``) is that of the second delay line while the line and the pixel's record are sound, and the travelling flag otherwise. The checksum lane marks a tile's last pixel by the pass start of the pixel after it. A pass-first flag lost between the head and the check point on pixel 0 of the pass that follows a tile's last pass would hide that tile's end from the checksum lane, and the end check would fail the tile before. With the flag taken from the line, the loss is reported only as a sideband fault of the pixel's own tile.
* The exit totals follow the valid pixels and pass boundaries of the record, so they stay paired with the feeder's pass totals after a sideband upset.
* The end of every tile is taken from the record. For a tile's last pass of L pixels, ``arr_acc_end_valid`` pulses in cycle T0 + L − 1 + ``ARR_OUT_LAT`` + N + 1 with the tile's bank on ``arr_acc_end_bank``. While the record of the pixel or of the pixel after it is not sound, or the pixel's record holds another pass tag than the travelling sideband, the end and its bank are taken from the travelling sideband. An upset of the record and a record read through a wrong index therefore neither lose the end of a tile nor add one.
* A parity failure of the entry write pointer is reported as a sideband fault of both banks.
* An entry is sound only where the index and lap it holds equal those that the pixel carries. The pass tag repeats every four passes and an entry is rewritten every four passes at N = 8 and every eight at N = 32, so without this a lost write or a write to the wrong entry would leave a record of an earlier pass with the same tag.

The entries are sized for the passes that can be in flight between the array input and the check point, and a record is rewritten only after the last pixel that names it has been checked.

Pass starts are at least ``PASS_MIN_PERIOD`` cycles apart, and a shorter pass is followed by idle cycles, so that one pixel of two passes reaches an accumulator lane at least that far apart. The feeder starts a tile's pass only when the rows it reads are resident in the scratchpad, its input-sum buffer is free and the shadow is ready.

The feeder starts a tile's last pass only when no earlier last pass is waiting for its verdict, or when exactly one is and the new pass has at least ``LAST_OVERLAP_MIN`` pixels. A last pass waits for its verdict until ``acc_act_syn_done`` pulses for it. This keeps the accumulator's single row-syndrome snapshot free for the next tile.

The rule holds when a verdict is held, for example in the cycle after a drain fault. Let tile t + 1 start its last pass while tile t waits. The row read of tile t waits only for its column end, its row reference and the take of the verdict of tile t − 1. That verdict has already been counted by ``acc_act_syn_done``, which pulses in the cycle after the take, so its hold ends at least two cycles before the pass starts. The column end and the reference of tile t come within ``ISUM_MAX_LAT`` + ``RCK_MAX_LAT`` = 2N + 20 cycles of the start, and the row read ends eight cycles later. Lane 0 of tile t + 1 writes its snapshot N + 3 cycles after its last pixel, so a last pass of about N + 27 pixels is enough and ``LAST_OVERLAP_MIN`` keeps more than 30 cycles in hand. A held verdict of tile t itself has already finished its row read. At N = 8 no pass reaches ``LAST_OVERLAP_MIN``, so every last pass waits for the verdict before it.

Input sums
~~~~~~~~~~

The input sum S[r] of a pass is the signed sum of exactly the bytes driven into row r for the pass's valid pixels, after padding and channel zeroing. The feeder presents each pass's sums to the row checker (``act_rck``, valid/ready, with the slot, the bank and the tile's first and last pass flags) no later than ``ISUM_MAX_LAT`` cycles after the cycle of the pass's last pixel on the sideband (T0 + L − 1), and no earlier than that cycle. It also pulses ``act_arr_isum_valid`` once per pass, in pass order and no later than that, with the pass total ``act_arr_isum`` for the array's exit check. The pass total equals the sum of the pass's S[r], and it is taken from the driven word before the skew, so an upset in the skew registers, which the row sums and the array see alike, still fails the exit check. A pass is not started while its sums would have no buffer.

Exit check
~~~~~~~~~~

A single upset of an activation register inside the array changes exactly one byte leaving the checksum column. The array therefore checks one total per pass. The bytes leaving the checksum cells are added along the rows, row r one cycle after row r − 1, which undoes the skew and yields the column total of pixel p one cycle after row N − 1 has passed it. The column totals of a pass are added in the exit total, which is segmented by the record. The feeder's pass totals wait in a queue in pass order, and each exit total is compared with the head of the queue. A pass whose total has not arrived ``ISUM_MAX_LAT`` cycles after its last pixel gets an entry marked lost, which fails the compare, and a total that no pass is owed is also a fault. Both are reported as an exit fault of the bank that the pass's record names. The queue holds the passes that can end within 2N + 2 cycles, and it is realigned once no pixel has entered for 2N + 4 cycles.

Array idle
~~~~~~~~~~

The array reports idle (``arr_idle``) when no pixel is in its delay lines, its exit queue has been realigned and no fault report is pending. It is idle no later than 2N + 8 cycles after its last input pixel, whatever its records hold. The top level reports the feeder and the array idle together to the command processor.

Row checker
~~~~~~~~~~~

For each pass the row checker reads the N rows of the pass's slot from the weight loader (``rck_wgt_rd``, request with the slot and row, then data with its own valid, in request order) and adds ``w[r][k] · S[r]`` into lane k, modulo 2^32. Lanes are cleared at a tile's first pass, and after the last pass the tile's row reference is presented to the accumulator (``rck_acc``, valid/ready, N words and the bank) no later than ``RCK_MAX_LAT`` cycles after the last pass's sums were accepted, provided the weight loader grants the reads.

The checker holds one pass at a time. The sums of the pass are taken into a single entry and shift down by one row with every returned read, so the sum of the current row always sits in the lowest ``ISUM_W`` bits of a register. Each of the N lanes multiplies its weight byte by that sum into a product register of exactly 8 + ``ISUM_W`` bits. In the next cycle the product is added into the low 8 + ``ISUM_W`` bits of the lane's 32-bit sum, and one cycle later the high bits take the carry of that add less the product's sign, modulo 2^32. Only the high bits wrap, and no adder is wider than the product. The weight loader drives zero read data in every cycle without a read valid, so the lanes keep their value without a hold multiplexer and the valid stays off the multiplier path. The lanes also hold the finished reference while it is presented, and no read is issued until the accumulator has taken it, which happens at the tile end.

A pass's sums are accepted in the cycle after the previous pass's last row has returned, so the checker takes N + 3 cycles per pass, and one more when a shadow load delays one of its reads. That is no more than the shortest pass period that the shadow load allows (``ARR_SWAP_GUARD`` + ``ARR_SH_LAT`` + 1 cycles), and the feeder's two sum buffers absorb the wait for a reference.

Both row counters restart when a pass is accepted, and returned data is taken only while a pass is held. A corrupted count or flag therefore gives a wrong reference, which the accumulator flags, or leaves the checker waiting, which a progress bound ends. The checker is idle when it holds neither a pass nor a result, and under ``cmd_abort`` it clears both in the first cycle. Reads still in the weight loader's pipeline are covered by the loader's own idle.

Accumulator and verdict
~~~~~~~~~~~~~~~~~~~~~~~

Each lane keeps its own memory per bank and its own address. On a tile's first pass a lane writes the sign-extended psum, on later passes it reads, adds and writes within ``ACC_RMW_MAX`` cycles, and on the last pass the final value also goes to both syndrome copies. Column syndromes are chained along the lanes with the skew: lane k adds its final value to the running sum from lane k − 1, and the checksum lane subtracts. Row sums are running sums per lane, captured into a snapshot when the lane's last pixel of the tile arrives.

The data lanes pass the sideband (valid, pass first, tile first and last, bank and pixel) from lane to lane, one register per lane. The checksum lane does not take it from lane N − 1. It takes the sideband of the array's check point behind the checksum cell of the last row (``arr_acc_ck_*``), which carries the same pixel in the same cycle and which the array compares with its own pixel count and pass record. A wrong pixel or bank in the data lanes' chain therefore writes the data words and the checksum word to different places, and the drain re-check fails even when the syndromes, which are formed from the accumulation stream, are clean. The checksum lane's bank and pass-first flag are those of the array's record and line where the record is sound, as described for the array's record.

The checksum lane's valid is the array's head decision carried to the check point, so the checksum lane writes exactly the pixels that the data lanes write. The ungated valid of the check point was not used, because the checksum lane would then write the pixels of a pass that the head drops, for example a stray pass into a bank that the output stage is draining, which breaks the bank ownership and fails the drain of a good tile. The decision is carried as its own delay line of ``head_ok``. A delayed copy of the presented valid would be equal to the data lanes' valid registers and would be merged with them by synthesis.

Row syndromes are formed when the tile's row reference is read. The reference of a bank is read once the bank's column syndromes have all left the checksum lane and no other tile is under evaluation. Both copies then read the reference from the row checker's handoff, one group of G = N/8 lanes per cycle in lane order (lanes gG to gG + G − 1 in cycle g, eight cycles at every N of 8 or more). Copy A subtracts the reference from the snapshot and copy B compares the two bit by bit, each with its own G subtractors or comparators, so both give zero exactly where the row sums agree. ``acc_rck_ready`` is raised with copy A's last group, so the reference stays at the handoff until both copies have read it. The verdict logic keeps the count of nonzero row syndromes (none, one, several), the lowest nonzero lane and its syndrome as the groups arrive. The copy compare checks, group by group, that both copies mark the same lanes nonzero and deliver their groups and their last group in the same cycles.

A tile ends when ``arr_acc_end_valid`` arrives for its bank, and only then is its row reference read. The accumulator compares this end with the one in its own sideband, the last pixel of the last pass as it leaves the checksum lane, which in a fault-free tile comes one cycle after ``arr_acc_end_valid``. A bank for which the two disagree is flagged as a sideband fault. A sideband upset therefore never leaves a tile without a verdict, and a tile whose own end is wrong gets the verdict CHECKER.

The verdict (``acc_cmd_vrd``, valid/ready) carries the bank, the kind, the lane, the pixel and the syndrome as the interface specification defines them for the error log. It is decided once the row syndromes and the row copy compare are in, and with the reference at the handoff within 20 cycles of the tile's last accumulation (the checksum lane's last pixel of the last pass) it is presented no later than ``VERDICT_MAX_LAT`` cycles after that accumulation. A single data error is corrected in the bank before the verdict is presented, A[k][p] − e in place of A[k][p]. A COL_CHECK verdict means that the checksum lane's word of pixel p is wrong, so it is repaired in the same way before the verdict is presented, A[N][p] + col[p] in place of A[N][p]. After every verdict that lets the tile be written, each pixel's stored words therefore satisfy the column identity exactly, and the output stage checks this again. ``acc_act_syn_done`` pulses when the verdict has been taken.

The verdict is presented only in a cycle in which ``cmd_acc_vrd_ready`` is high, so it is taken in the cycle in which it is presented, and the command processor's ready must not depend on the verdict's valid. The checker-fault reports of a bank are kept per bank: ``arr_acc_fault`` and ``wgt_acc_fault`` with that bank, and the end mismatches above. Every report of a bank made in any cycle up to and including the cycle in which the bank's verdict is taken belongs to that verdict and makes it CHECKER, with lane and pixel 0 and the source bit of every such report in its syndrome, together with the copy-compare bit when the copies differed. A report that arrives after the correction of a single error has been decided still turns the verdict into CHECKER. The correction is written all the same, and the tile is retried. A report made in the cycle after the take belongs to the bank's next tile. A layer start or an abort clears the reports.

Under ``cmd_abort`` the verdict logic, the correction and the row read are cleared at once. The records of the tiles in the banks are dropped as soon as no array value is in any lane and no end record is arriving, so the accumulator is idle no later than N + 9 cycles after the last value or end record from the array, whatever its records hold.

The output stage reads a bank by presenting ``out_acc_rd_en`` with the bank and pixel in cycle T, and all N + 1 lanes of that pixel are on ``acc_out_rd_data`` in cycle T + ``ACC_RD_LAT``. The checksum word is selected by a bank register of its own (``rd_check_bank_q``). Synthesis is told to keep equal registers apart, because this register and others of the check logic hold the same value as a register of the datapath by design and would otherwise be merged into one. A fault in either select returns words of two banks, which fail the drain re-check. Storing the checksum word inverted in bank 1 and undoing that in the re-check would also catch a wrong bank from the output stage, but it adds an inversion to the checksum lane's read-modify-write, its correction and the re-check, and the separate select is the smaller change for the faults of the accumulator.

Drain
~~~~~

A drain job from ``mnt_cmd`` carries the bank, the k-group, the tile origin and the pixel count. The output stage reads every pixel of the bank, requantizes it (or passes the raw INT32 words) and writes it, pulses ``out_cmd_bank_free`` when its last read of the bank is done, and pulses ``out_cmd_written`` with the k-group when the last write response of the tile has arrived. Drains complete in the order they were accepted.

Every pixel read is re-checked in ``mnt_out_recheck``. The N data lanes and the inverted checksum lane are reduced by a tree of 3:2 carry-save adders to two words, and the pixel fails when the two words plus one are not zero modulo 2^32, which is tested bit by bit without a carry chain. The difference d is therefore tested exactly, and a single wrong word in any lane, the checksum lane included, fails its pixel. Half of the tree's levels are computed in the cycle of the read data and the rest with the test in the next cycle, so the result is known two cycles after the read data. A beat enters the write buffer (32 beats) only together with the result of its pixel. A raw beat reaches the gate with the result of its pixel, and an INT8 beat later. The write buffer's requests follow the contract of the DMA clients above. A request goes to the DMA once its last beat is buffered, and its beats leave the buffer as the DMA pulls them. From the first failing pixel of a tile on, no beat of the tile is buffered, and every request of the tile that holds a failing or later pixel is dropped with the beats already buffered for it. A request whose beats all passed is presented to the DMA and completes normally, because its pixels come before the failing one. The bank is freed as usual when its reads are done. Once the taken requests are all done, the stage pulses ``out_cmd_drain_fault`` with the tile pixel index of the first failing pixel in place of ``out_cmd_written``, in drain order.

Every finished beat carries its code (see DMA clients) into the write buffer, formed at the lane output from the registers that the lane checks compare. The gate handles a beat whose output check failed (``beat_bad``) like a failed re-check result, so neither that beat nor any later beat of the tile is buffered, and the tile ends failed. The gate keeps the sources of every failure in the tile and the pixel of the first one.

A failure that the DMA reports for a buffered beat fails the tile of that beat. ``mnt_out_wtrack`` keeps one slot per tile, in tile order, from the tile's first presented request to its end report, with the beats presented for the tile and not yet taken by the DMA and a fail flag. A dropped request that ends a tile ends its slot as well. The beats of a tile's requests are offered together and the DMA takes beats in the order they are offered, so a taken beat belongs to the oldest slot that still owes beats, and ``dma_out_wd_in_bad`` sets that slot's flag. The W register holds the last beat taken until WREADY, so ``dma_out_wd_reg_bad`` sets the flag of the slot of the last beat taken. The register check reads only registers, so a ``dma_out_wd_reg_bad`` in a cycle in which the DMA also takes a new beat belongs to the beat still held in the register, which was taken in an earlier cycle, and it sets the flag of that beat's slot. A ``dma_out_wd_in_bad`` of the same cycle sets the flag of the new beat's slot. Both flags come before the write response of the beat's burst, and a tile's end is reported only after the responses of all its requests, so the flag is read after it is set and the slot is not reused before. A failure is therefore charged to its own tile and never to another tile in flight, whichever bank that tile came from. Four slots are enough, because the walk starts no tile while four are in flight. The tracker is cleared under abort, when no failure is reported.

The registers of the write path that decide whether a request is presented and which beats go with it are kept in three copies and read through their vote (``mnt_dma_vote``). They are the valid of the presented request, the count of beats owed to requests the DMA has taken, the count of beats of dropped requests still to be discarded, and in each queue of the write path (``mnt_out_fifo``) the write and read pointers, the pending memory read, the number of filled head registers and the entry count. A copy flipped by a single upset is outvoted and rewritten at the next edge, so the request and write data ports behave as they would without the upset. Without the vote, a valid that rises on its own or a request queue pointer that jumps would present a stale request again, whose burst would take the next request's beats with passing codes, and an owed count flipped upward would keep the stage from reporting idle. The address and length of the presented request and of the queued requests, the tile's request count, the count of write responses and the slots of the tile tracker are single registers, and a single upset of them is not caught in the write path.

The beat code binds the bytes, strobes and last flag of a beat together but not to the beat's place in the buffer. The write path therefore counts the beats pushed into the buffer and the beats popped from it in two 8-bit sequence tags, which are kept apart from the buffer's pointers. The push tag is added modulo 2 to the byte parities 0 to 7 of the code as the beat enters the buffer, and the pop tag is removed in the same way as the beat leaves, so the code at the write data port is the one defined under DMA clients. A beat read from another slot than the one the pop tag expects, for example after a read address fault, keeps the tag of its own push and fails the DMA's check as it is taken, so its tile is retried. A flush empties the buffer by setting the pop tag to the push tag, and beats left in the memory by an earlier layer keep their older tags. A wrong beat passes only when its tag equals the expected one modulo 256.

At the end report of a tile with a failure before the buffer or a set flag, ``out_cmd_drain_fault_src`` gives the sources (bit 0 the drain re-check, bit 1 an output check) with ``out_cmd_drain_fault``, and the pixel is that of the first failure before the buffer, or 0 when there was none.

The command processor treats a drain fault like a failing verdict of that tile. It logs a CHECKER entry with syndrome bit 4 for the drain re-check and bit 6 for an output check, both when both failed, and a first attempt is retried while a second ends the layer as uncorrectable. The tile does not count as written. Its bank has already been freed, so the retry takes the next free bank like any pending retry, and the command processor keeps the records of drained tiles and of tiles waiting for a retry in ``mnt_cmd_retry``. The loop nest, the weight and parameter loads and the job issue are in ``mnt_cmd_sched``, and the bank table with the verdicts, drains and error-log entries is in ``mnt_cmd_bank``. A drain fault during an abort is dropped.

A beat that fails its W register check while it is presented may already have written wrong bytes, and only the retry of its tile writes them again. The DMA therefore also sends the pulse to the command processor (``dma_cmd_wd_reg_bad``), which keeps a flag that the pulse sets and the start of every layer clears. A layer that ends through the clean abort while the flag is set ends with code UNCORRECTABLE and ``fault_o``, whatever the cause of the abort, and LAYER_STATUS bits 10:8 and ERR_ADDR are not written. This holds also when the failed tile was retried before the abort. A layer that ends OK has retried every failed tile, so it needs no such rule. A beat that fails as it is taken writes no byte and does not set the flag.

Output checks
~~~~~~~~~~~~~

Every value that leaves the drain re-check is checked again on its way to the write buffer, with residue codes carried beside the datapath. A code is the residue modulo m = 2^K − 1 with K = ``OUT_RES_K`` from the parameter file, 4 in this version (m = 15), and 2 or 8 are allowed. Because K divides 16, the weights 2^16, 2^32 and 2^64 are all 1 modulo m. The residue of a 32-bit or 64-bit word is therefore the sum of its K-bit chunks, the sign bit of a two's-complement value weighs −1, and multiplying by 2^sh rotates a residue by sh mod K. ``mnt_out_residue`` adds the chunks in 3:2 levels whose carry out of the top bit wraps to bit 0 and ends with one K-bit addition with end-around carry. A single wrong bit changes a value by a power of two, which is never a multiple of m, so every single-bit error of a checked register is seen. K = 4 was chosen by the stuck-at coverage of one lane with its check (``mnt_out_qlane``), given under Stuck-at faults. It is the smallest K at which no fault of the lane was left that writes wrong bytes and is never flagged, and K = 8 costs 749 more cells per lane for a small gain.

The codes start where each value enters the output stage.

.. list-table::
   :header-rows: 1

   * - Value
     - Code
     - Formed in
   * - bias, multiplier and shift of a channel
     - residue plus the tag {k-group[1:0], quarter}, stored beside the value
     - ``mnt_out_param_code``, from the read beat that loads the value
   * - accumulator of lane c
     - residue plus the quarter c / (N/4)
     - ``mnt_out_cap_code``, from the bank read data that the drain re-check sees, as the pixel is captured
   * - live mask, request-last and tile-last of a pixel
     - parity of each quarter of the live mask, and the parity of the two flags
     - ``mnt_out_walk_code``, from its own copy of the job and its own counters
   * - k-group and pixel of a read
     - the k-group's two low bits and the pixel's lowest bit
     - ``mnt_out_walk_code`` for the k-group, the walk's read register for the pixel
   * - bias, multiplier and shift slot
     - the epoch of the load that wrote the code, stored beside it
     - ``mnt_out_param_code``

The tag of a parameter counts the beats of its load apart from the loader's own count, so a beat that is written to the wrong slot keeps the tag of the quarter it came from. The residues of a bias or multiplier beat are registered before the tag is added, so their codes are stored one cycle after the values, well before the load reports done. A lane subtracts from every operand code the tag it expects: the k-group bits of its read, the half from the emission position that ``mnt_out_cap_code`` counts apart from ``emit_sub_q``, and the quarter of the lane. An operand of another channel, half, buffer or k-group, or a parameter left in a buffer by the load two k-groups earlier, arrives with its own tag and fails the first check that reads it.

A parameter left in its slot by an earlier load is caught by the load epochs, whatever its tag. Each buffer has an epoch bit that toggles as every load into the buffer starts, and ``mnt_out_param_code`` stores the epoch of the load beside every code it writes. A second bit per buffer holds the epoch that the lanes expect, which takes the load's epoch when the load's ninth beat arrives by the tag's own beat count. The buffer of the expected epoch is named by the k-group bit that the lane side carries, not by the datapath's select. Every emitted half compares the stored epochs of its two bias, two multiplier and one shift slots with the expected epoch, and a difference fails the half's beat. A slot whose write was lost therefore keeps the other epoch and fails, whether its old value came from the previous layer, which also puts k-group 0 in buffer 0, or from the k-group two loads earlier. The same module marks every beat whose code is written, numbered by the tag's beat count and cleared as a load starts, and the load reports done only when all 9 are marked. A lost write is therefore found as the load ends, before any tile uses it, and should a done be given all the same, the epoch still fails the slot at its first use. A value whose own write is lost while its code is written keeps its old value under a new code, which fails unless each of the N/4 values of the beat has the same residue as its replacement.

The walk itself is checked by ``mnt_out_walk_code``, which walks every drain job a second time from the job as it arrives on the command port. It keeps its own copies of the waiting and the active job, its own pixel index, pixel count, column and request fill, and its own first address and row address of the job, formed from the layer configuration by multipliers of its own. It steps them with the walk's start and issue. In the cycle after every issue it compares, bit by bit, what the walk presents:

* the bank, buffer and pixel index of the bank read and its request-last and tile-last flags,
* the address and length of a write request as it is pushed to the write buffer,
* the k-group of a tile entry,
* and, while a job waits, the walk's copy of its bank, k-group, origin and pixel count.

A bank read, request or tile entry that the check does not expect, and one that it expects and does not see, fail as well. Tile-last is expected exactly when the check's pixel index reaches the job's pixel count less one, so a tile ends at the job's pixel count. A difference marks the pixel read in that cycle, or the next pixel read when none is, and a difference in the waiting job marks every pixel of that job. The mark travels with the pixel's codes through ``mnt_out_cap_code`` to ``mnt_out_beat_check``, which fails the pixel's beat. The request that holds the beat is dropped and the tile fails as an output check, so a request whose address differs is never presented. A request or tile entry pushed without the read flag that ends it, or the reverse, would shift the order in which the write buffer pairs requests with their verdicts and tile entries with tile ends. Such a difference therefore marks every later pixel read, so the retried tile fails again and the layer ends as UNCORRECTABLE, whose abort clears the mark. The check also supplies the k-group bits, the flag parity and the live parities that travel with the read, so none of them comes from a register it checks.

Each requantization lane is checked by ``mnt_out_lane_check``, which runs beside ``mnt_out_lane`` with the same stage enables. The table gives the register each check reads and what it must satisfy, with r() the residue, t the biased accumulator, u the product, q the quotient and rem the low sh bits of u.

.. list-table::
   :header-rows: 1

   * - Stage
     - Register
     - Check
   * - 2
     - ``sum_s2`` (33 bits with the carry), ``mult_s2``
     - r(low 32 bits of sum) + carry = r(acc) + r(b), and r(mult) = r(m)
   * - 6
     - ``prod_s6``, ``shift_s6``
     - r(u) = r(t) · r(m), with r(t) = r(acc) + r(b) − carry − sign of t and the multiplier's sign taken off r(m), and r(shift) equal to its code
   * - 7
     - ``fine_s7``
     - equal to the low three bits of the checked shift
   * - 8
     - ``fine_s8``
     - r(q) · 2^sh + r(rem) = r(u), with rem masked from ``prod_s6``, the round bit equal to bit sh − 1 of u, or 0 when sh = 0, and bits 63 − sh to 63 of q equal to the sign of u
   * - 9
     - ``byte_s9``
     - equal to the byte decided again from the whole quotient and the round bit

In the table r() of a 32-bit register is the residue of its bits read as an unsigned number, and r(acc) and r(b) are the operand codes less their tags. Their sum r(acc) + r(b) modulo m is the prediction that the check registers at stage 2 and carries on. The stage 2 check compares it with the residue of the low 32 bits of ``sum_s2`` plus its carry bit. The residue of t is formed from the same prediction, less the carry and less bit 31 of ``sum_s2``, the sign of t, and not from the sum again. The wrapped value t is therefore derived from bits that the stage 2 check has already covered. The saturation and ReLU decision of stage 9 is made by comparisons of the 64-bit quotient in the check module, apart from the datapath's decision on the quotient's upper bits. The check also carries the pixel's lowest bit and the half beside the residues, with the lane's own stage enables, so a stage that keeps the value of the half before it or loses one is seen where the value leaves the lane.

The sign run of q is compared because a stuck select or sign fill in the shifter sets or clears a whole run of 4, 8, 16 or 32 bits, an error of (2^j − 1) · 2^i that m divides whenever K divides j. The mask of the run is decoded in the check from the checked shift amount, and the sign is taken from ``prod_s6``, both carried in registers of the check.

The check of ``fine_s8`` is arranged for timing. The check forms r(u) − r(rem) from its own registers one stage ahead, and compares r(q), with the sign of q taken off, with that difference rotated back by the fine amount. Rotation is a bijection modulo m, so the test is the one in the table. A product residue of all ones, which no fault-free value has, is carried as all ones so that it still fails. The rotation never sees the bits of the fine amount from log2 K up, and the sign-run mask sees a shift made longer only where the extra bits of q differ from the sign. The check therefore also carries the parity of the whole checked shift from stage 7 and compares it with the shift amount it uses for q.

``mnt_out_beat_check`` takes every half of an INT8 pixel at the lane output and every raw word in the raw word register. For an INT8 half, every lane must report no failure and hold the expected pixel bit and the half that the sideband names, and the sideband's live mask, request-last, tile-last and half flag must match the parity carried from the walk and the emission position. A high half must follow a low half. For a raw word, the residue of each of its N/4 words must match the captured code less the quarter that the emission position names, the four strobes of each lane must be equal and match the quarter's live parity, and the end and last flags must agree with the quarter and the flag parity. The expected pixel bit, and for raw beats the quarter, come from a position count kept in the check module. It advances with every beat and restarts after the last pixel of a tile, so a lost, repeated or misplaced beat fails the rest of its own tile and the next tile starts clean. An INT8 half also fails when the walk check marked its pixel or one of its parameters carries another epoch, and a raw word when the walk check marked its pixel. The mark and the epoch result travel beside the lane stages with the stage enables, like the sideband parity.

The beat leaves one cycle after its high half or raw word, together with its code and result (``beat_code``, ``beat_bad``). The code holds the even parity of each byte with its strobe and a copy of the last flag, and it is formed from ``byte_s9`` and the raw word register, the registers the checks read. The low half waits in ``low_bytes_q`` with its byte parities and its result. The result goes with the beat to the write buffer's gate, which handles it like a failed re-check of its pixel. The extra register stage adds one cycle to a drain and leaves the measured utilization unchanged.

The checks have these limits.

* Two or more wrong bits whose sum is a multiple of m are not seen, so a stuck-at fault inside the arithmetic can pass at some values and is seen at a later one.
* An error on a multiplier operand inside the multiplier is not seen by the product check when the other operand's residue is 0, one value in m. The operand registers themselves are checked at stage 2.
* A shift amount inside the coarse or fine shifter that is off by a multiple of K changes q by a power of 2^K, which keeps the residue when the bits it skips have residue 0. The fine amount register is compared as it is, the shifter's internal selects are not.
* A run of bits set or cleared below bit 63 − sh of q is seen only by the residue. Such a run lies in the sign copies of q when u is small (a stuck gate of the coarse shift sets bits 23 to 54 of q at u = 1 and sh = 8), and it is missed at the values where its error is a multiple of m.
* With K = 2 the tag weights 4 and 8 are 1 and 2 modulo 3, so some confusions of buffer and k-group carry equal tags. At K = 4 the tags {k-group 3, quarter 3} = 15 and {k-group 0, quarter 0} = 0 are equal modulo 15. Those two parameters lie in different buffers and in different quarters, so only a select that is wrong in buffer, half and quarter at once reads one for the other. No single upset of the select registers does that, and the epoch does not help there, because the two buffers' epochs may be equal. A parameter left from an earlier load of the same buffer carries the other epoch, whatever its tag.
* Only the last load of a buffer is told apart from the one before it. A slot left unwritten by two loads in a row carries the expected epoch again, and an aborted load leaves such slots, but the written-beat check still fails the next load that loses a write.
* The walk check covers the walk's registers up to the push into the write buffer, and the request parity covers the address and length from there to the bus. The k-group in the write buffer's tile queue is not covered.
* The code protects the beat from the lane output on. The write buffer and the DMA's write data register check it.

Bank ownership
~~~~~~~~~~~~~~

A bank belongs to exactly one owner at a time: the feeder's tile from its first pass to its verdict, then the accumulator for correction, then the output stage for the drain. Array values reach the accumulator only with the bank that the array's record names for their pass, only while the command processor lists that bank as fed, and only from a tile whose first pass was the first in the bank since it was issued. A sideband upset inside the array or in the feeder therefore cannot change a bank that another owner holds or that holds another tile. A bank whose tile is retried or whose layer is aborted is freed at its verdict. A tile that fails the drain re-check is retried once its bank has been read, and several such retries can wait at once.

Memories
--------

Every memory sits behind ``mnt_ram_sp`` (single port) or ``mnt_ram_1r1w`` (one read and one write port). A wrapper maps an array over 4,096 bits to the ASAP7 macros named below when ``MNT_MACROS`` is defined, and otherwise keeps its behavioural model for simulation. Read data follows one cycle after the read. Memories are not reset.

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization (N = 32)
     - Macro
   * - Scratchpad
     - 8 banks × 1,024 words × 256 bits
     - fakeram7_256x256
   * - Weight store
     - 2 banks (even and odd rows) × 1,024 rows × 256 bits
     - fakeram7_256x256
   * - Checksum filter store
     - 2,048 rows × 26 bits
     - fakeram7_2048x39
   * - Accumulator
     - 2 banks × 33 lanes × 256 × 32 bits
     - fakeregfile_128x64
   * - Write buffer
     - 32 beats × 322 bits (256 data, 32 strobes, last, 33 code bits)
     - 7 × fakeregfile_32x46

An array of 32 words and over 4,096 bits in ``mnt_ram_1r1w`` is built from fakeregfile_32x46 macros side by side, 46 bits each, with every write-mask bit set and the pad bits of the last macro written as zero. The macro reads in the cycle after its read enable, like the behavioural model, with its data 218 ps after the clock and 50 ps of setup on its inputs in the platform's Liberty file. The simulation model in ``dv/gls`` returns the old row for a read of the row written at the same edge. At N = 8 the write buffer holds 2,624 bits and stays in flops.

Measured results
----------------

The figures below were measured by the make target named with each, on this version of the RTL and constraints. Utilization uses the testbench memory with a fixed latency of 100 cycles for read data and write responses and no backpressure, at N = 32.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Target
     - Measured by
   * - MAC utilization, 3×3 stride 1, C = K = 64, 56×56
     - 97.4 %
     - ≥ 90 %
     - ``make test`` (``top_util_3x3s1_n32``)
   * - MAC utilization, 3×3 stride 2, C = K = 64, 28×28 from 56×56
     - 85.3 %
     - ≥ 80 %
     - ``make test`` (``top_util_3x3s2_n32``)
   * - MAC utilization, 1×1, C = K = 256, 28×28
     - 86.1 %
     - ≥ 80 %
     - ``make test`` (``top_util_1x1_n32``)
   * - worst verdict latency after a tile's last accumulation
     - 23 cycles
     - ≤ 48
     - ``make test``, the verdict-latency monitor in every top-level test
   * - synthesized cells, N = 32 and N = 8
     - 645,242 and 281,150
     - 
     - ``make synth``
   * - timing at 2.5 ns, slow corner, whole block
     - met by 65 ps at N = 32 and by 3 ps at N = 8, by the synthesis layout estimate
     - met
     - ``make synth``
   * - check and duplicated logic, N = 32
     - 18.3 % of cells (118,318 of 645,242)
     - ≤ 8 %
     - ``make synth``, missed
   * - mandated checks alone, N = 32 (table below)
     - 10.5 % of cells (67,499 of 645,242)
     - ≤ 8 %
     - ``make synth``, missed
   * - layout of the whole block at N = 32, WC and BC
     - every net routed, no router DRC violation, setup slack +267.8 ps (WC) and +651.0 ps (BC), hold slack +53.5 ps (WC) and +12.6 ps (BC), no transition or capacitance violation, routed netlist proved equal to the RTL
     - routed, no DRC violation, no negative slack
     - ``make pnr`` (``make pnr-top N=32``)
   * - layout of the whole block at N = 8, WC and BC
     - every net routed, no router DRC violation, setup slack +248.7 ps (WC) and +619.1 ps (BC), hold slack +77.4 ps (WC) and +16.7 ps (BC), no transition or capacitance violation, routed netlist proved equal to the RTL
     - routed, no DRC violation, no negative slack
     - ``make pnr`` (``make pnr-top N=8``)
   * - stuck-at faults of the array and accumulator that change an output and are flagged, N = 8
     - 99.77 % (12,854 of 12,884) in a sample of 20,000 of 303,950 faults, 95 % lower bound 99.67 %
     - ≥ 99 %
     - ``make faultsim``
   * - stuck-at faults of one requantization lane with its check that change a byte and are flagged at every wrong byte, k = 2, 4 and 8
     - 93.55 %, 95.60 % and 97.06 % (98.26 %, 99.24 % and 99.60 % at the first wrong byte), with 5, 0 and 0 faults never flagged
     - none set
     - ``make faultsim-lane``, run as the last step of ``make faultsim``

The structures that the requirements mandate take 10.5 % of the cells on their own, so the budget of 8 % cannot be met by making the other checks smaller. Their cells below are from ``make synth`` at N = 32, the same run as the check share above. The checksum lane of the accumulator is counted as one of the 33 lanes, as in the check share.

.. list-table::
   :header-rows: 1

   * - Mandated structure
     - Modules
     - Cells
     - Share of the block
   * - checksum column of the array
     - ``mnt_array_ck_cell`` (32)
     - 13,699
     - 2.12 %
   * - checksum lane of the accumulator
     - one of the 33 ``mnt_acc_lane``
     - 531
     - 0.08 %
   * - row checker, 32 lanes
     - ``mnt_rck``
     - 15,388
     - 2.38 %
   * - row and column syndromes, two copies
     - ``mnt_acc_syn`` (2)
     - 30,079
     - 4.66 %
   * - input sums
     - ``mnt_act_isum``
     - 6,759
     - 1.05 %
   * - the two checksum filter builders
     - ``mnt_wgt_filt_tree``, ``mnt_wgt_filt_chain``
     - 1,043
     - 0.16 %
   * - total
     -
     - 67,499
     - 10.46 %

The check logic is counted in full for every module of ``syn/check_modules.txt``, with one of the N + 1 accumulator lanes and one of the two copies of the loop nest. A listed module inside another listed module is counted at its own share, and a listed module that synthesis does not keep under ``mnt_top``, for example because its outputs drive nothing, fails the count. The parity and compare logic of the command processor and the request parity checks of the DMA sit in modules of their own and are counted. The parity that the write buffer forms for each write request is not in a module of its own and is not counted.

Stuck-at faults
~~~~~~~~~~~~~~~

The array and the accumulator unit of the N = 8 build are synthesized apart, with the accumulator memories left as black boxes and modelled at their pins, and each cell pin is held at 0 and at 1 while seven layers recorded at the ports of the two modules are replayed (14,312 cycles, 15 tiles). A fault changes an output when drained accumulator data differ from the fault-free replay. It is flagged when every tile whose data it changes gets a verdict other than CLEAN or fails the drain re-check. The replay has no retry. The definitions, the stimulus and the flow are given in the fault simulation notes of the verification manual.

Of the 30 faults in the sample that change an output and are not flagged, 29 lie in the first copy of the array's pass-sequence check (``mnt_array_side``), on the pass count with its increment and parity, the bank and reject flag of the sequence, the compare with the layer's pass count and the gates that form the pass start. They lose tile ends, so later tiles get no verdict or are moved. The last is on the accumulator's drain read enable, at one inverter that synthesis shares between the holds of the two drain bank selects (``rd_bank_q`` and ``rd_check_bank_q``). With that pin stuck at 0 both selects stay at bank 1 once it is read, so later drains of bank 0 return data and checksum words of bank 1, which pass the re-check, and five tiles get CLEAN verdicts with changed data. For 17 of the 30 the first tile they change is flagged and for the other 13 it gets no verdict, so the engine ends the layer with ``fault_o`` at that tile, by the retry or by the tile bound. No fault of the sample gives its first changed tile a CLEAN verdict. Earlier runs showed a pixel-index bit of the first accumulator lane and the drain bank select writing wrong data with CLEAN verdicts, which the checksum lane's own sideband and bank select now catch except through the shared inverter above, and 45 escapes in the pass-sequence check, which the second copy of the check in its own module and the check of the record index reduced to 26 in the run before the ports were given a drive and a load.

One requantization lane with its residue check (``mnt_out_qlane``) is synthesized alone for each modulus m = 2^k − 1 of the output checks, and every pin fault is simulated on 3,000 operand sets whose bytes a model of the requantization gives. A fault is flagged when the check fails at every value whose byte it changes.

.. list-table::
   :header-rows: 1

   * - k (m)
     - Cells, lane and check
     - Flagged at every wrong byte
     - Flagged at the first wrong byte
     - Never flagged
   * - 2 (3)
     - 5,571 (4,383 and 1,188)
     - 93.55 %
     - 98.26 %
     - 5
   * - 4 (15)
     - 5,964 (4,376 and 1,588)
     - 95.60 %
     - 99.24 %
     - 0
   * - 8 (255)
     - 6,643 (4,412 and 2,231)
     - 97.06 %
     - 99.60 %
     - 0

Every fault that is not flagged at all of its wrong bytes lies in the lane and gives an error that is a multiple of m at some values. They are in the partial products of the multiplier (2,011, 1,360 and 936 faults), the shifter (26, 21 and 3) and the lane's stage enables (30, 28 and 6), whose faults escape where the old and new residues agree. The five faults never flagged at k = 2 are in the multiplier, and one of them changes 293 bytes. Before the sign run of q was compared, 17, 12 and 7 faults of the shifter were never flagged, because a stuck select or sign fill changed a whole run of the quotient's sign copies. K = 4 is kept, because k = 8 adds 679 cells to each lane, about 11,000 for the 16 lanes at N = 32, for 1.46 points at every wrong byte and 0.36 at the first, and the check share is already over its budget. The flow and the classes are given in the fault simulation notes.
