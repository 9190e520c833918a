Keatite-MUD interface specification
===================================

Keatite-MUD is an uplink MMSE detector for 64-antenna massive-MIMO cells. Software places job descriptors in a ring in memory and rings a doorbell. For every descriptor the block reads 16-bit I/Q samples and channel estimates over two AXI4 read managers, equalizes every subcarrier of the allocation, and writes 8-bit max-log LLRs, a fault map and exactly one status record over an AXI4 write manager. This document fixes everything that is seen at the ports and in memory. The arithmetic is given bit-true in ``doc/arithmetic.rst``.

We use these symbols throughout: B antennas (16, 32 or 64), U layers (1 to 16), N resource blocks (RBs) of the allocation, K = 12 N subcarriers, 12 data symbols per job, k the subcarrier index within the allocation (0 to K-1) and t the data symbol (0 to 11).

Ports
-----

One clock and one synchronous active-low reset. All ports of ``kt_mud`` are flat.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 320 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 subordinate
   * - ``apb_paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``apb_pwdata``
     - in
     - 32
     -
   * - ``apb_pstrb``
     - in
     - 4
     - byte enables of a write
   * - ``apb_pprot``
     - in
     - 3
     - ignored
   * - ``apb_prdata``
     - out
     - 32
     -
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1
     -
   * - ``smp_ar*``, ``smp_r*``
     - 
     - 
     - AXI4 read manager, 1024-bit data, 40-bit address, 4-bit ID. Samples
   * - ``chn_ar*``, ``chn_r*``
     - 
     - 
     - AXI4 read manager, 512-bit data, 40-bit address, 4-bit ID. Channel estimates and descriptors
   * - ``wr_aw*``, ``wr_w*``, ``wr_b*``
     - 
     - 
     - AXI4 write manager, 512-bit data, 40-bit address, 4-bit ID. LLRs, fault map, status
   * - ``irq``
     - out
     - 1
     - level interrupt

Each AXI4 manager drives ``ARID/AWID``, ``ADDR``, ``LEN``, ``SIZE``, ``BURST``, ``CACHE`` and ``PROT`` on its address channel, and ``WDATA``, ``WSTRB``, ``WLAST`` on the write data channel. ``SIZE`` is always the full bus width (3'b111 on the sample port, 3'b110 on the others), ``BURST`` is always INCR, ``CACHE`` is 4'b0011 and ``PROT`` is 3'b000. The rules below hold on every manager:

- No burst crosses a 4 KB boundary, and no burst is longer than 256 beats.
- At most 16 bursts are outstanding per port. An ID is reused only after the response of its previous burst has been received in full.
- Read data of different IDs may be interleaved and may return in any order. ``RREADY`` is high whenever the block is out of reset.
- A read beat whose ID has no outstanding burst, or that follows the last beat of its burst, is dropped without an error or an effect on any job.
- Write data follows the order of the write addresses. A W beat may precede its AW handshake by at most the beats of one burst.
- Every write beat's ``WSTRB`` enables exactly the bytes the block owns at that address, so bytes outside the output buffers are never modified.

Reset
-----

Every VALID and every READY output is low from the first rising clock edge at which ``rst_n`` is low, because the reset is synchronous, and ``apb_pready`` is low while ``rst_n`` is low, so no port accepts a transfer. ``rst_n`` low at one rising edge is a complete reset, and no longer reset is needed. Reset clears every register, queue pointer, context, counter and error log entry. Outstanding AXI transactions are abandoned: a response that arrives after reset is not expected, so the memory system must be reset together with the block, as AXI requires. Reset does not change memory. A job in flight at reset has no status record and some of its outputs may have been written. The first cycle after ``rst_n`` rises accepts APB accesses.

Registers
---------

The registers are 32 bits wide at word addresses. A write honours ``PSTRB``, except a write of ``ERRLOG_POP``, which removes the oldest entry whatever its ``PSTRB``. An access to an address not listed returns ``PSLVERR`` (a read returns zero and a write changes nothing), as do a write to a read-only register and a read of the write-only ``ERRLOG_POP``. Every access completes with ``PREADY`` asserted in its first access cycle, so the block adds no wait states.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4B54_4D44
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0000
   * - 0x008
     - ``CAPS``
     - RO
     - [0] IDFT built (``KT_HAS_IDFT``), [1] precoder export built (``KT_HAS_PRECODER``), [2] adaptive mode built, [3] approximate mode built, [31:16] Gram array lanes
   * - 0x010
     - ``CTRL``
     - RW
     - [0] ``ENABLE``: fetch descriptors. [1] ``HALT_CLEAR``: write 1 to leave the halted state (reads 0)
   * - 0x014
     - ``STAT``
     - RO
     - [0] ``BUSY``: a job is in a context. [1] ``HALTED``. [2] error log not empty
   * - 0x020
     - ``RING_BASE_LO``
     - RW
     - ring base address bits 31:8 (bits 7:0 read 0)
   * - 0x024
     - ``RING_BASE_HI``
     - RW
     - [7:0] ring base address bits 39:32
   * - 0x028
     - ``RING_SIZE``
     - RW
     - [12:0] number of descriptors, 2 to 4096. Reset 2
   * - 0x02C
     - ``PROD_IDX``
     - RW
     - [11:0] producer index (doorbell)
   * - 0x030
     - ``CONS_IDX``
     - RO
     - [11:0] consumer index
   * - 0x034
     - ``TIMEOUT``
     - RW
     - [23:0] AXI timeout in cycles, reset 65,536. Zero is not accepted
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - [0] ``DONE``: a status record was written. [1] ``JOB_ERROR``: a status with a code other than OK was written. [2] ``FATAL``: a status write failed and the queue halted. [3] ``ERRLOG``: an entry entered the error log
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - [3:0] enables for the bits of ``IRQ_STATUS``
   * - 0x050
     - ``ERRLOG_STAT``
     - RO
     - [4:0] entries held (0 to 16), [8] overflow: an entry was dropped because the log was full
   * - 0x054
     - ``ERRLOG_POP``
     - WO
     - any write removes the oldest entry and clears the overflow bit
   * - 0x058
     - ``ERRLOG_CODE``
     - RO
     - oldest entry: [7:0] completion code, [15:8] detail, [17:16] context tag
   * - 0x05C
     - ``ERRLOG_JOB``
     - RO
     - oldest entry: job ID
   * - 0x060
     - ``ERRLOG_ADDR_LO``
     - RO
     - oldest entry: address bits 31:0
   * - 0x064
     - ``ERRLOG_ADDR_HI``
     - RO
     - oldest entry: [7:0] address bits 39:32
   * - 0x070
     - ``JOBS_DONE``
     - RO
     - status records written since reset
   * - 0x074
     - ``JOBS_FAILED``
     - RO
     - status records with a code other than OK

``irq`` is registered. It is high while any bit of ``IRQ_STATUS`` and its enable are both set, and it changes in the same cycle as ``IRQ_STATUS``, but a write of ``IRQ_ENABLE`` reaches it one cycle later. ``RING_BASE_*`` and ``RING_SIZE`` accept writes only while ``ENABLE`` is low and ``STAT.BUSY`` is low; a write at another time returns ``PSLVERR`` and changes nothing. An accepted write of ``RING_SIZE`` sets ``PROD_IDX`` and ``CONS_IDX`` to zero, so a resized ring starts empty at index 0. A write of ``PROD_IDX`` at or above ``RING_SIZE``, of ``RING_SIZE`` outside 2 to 4096, or of zero to ``TIMEOUT`` returns ``PSLVERR`` and changes nothing. Bits outside the fields are ignored on write and read as zero. An empty error log reads zero in every entry field.

Descriptor ring
---------------

The ring holds ``RING_SIZE`` descriptors of 256 bytes at ``RING_BASE + 256 i``. The ring is empty when ``PROD_IDX`` equals ``CONS_IDX``, and software keeps at most ``RING_SIZE - 1`` descriptors in it. While ``ENABLE`` is high and not halted, the block fetches descriptors in ring order from ``CONS_IDX`` up to ``PROD_IDX``, with at most four descriptors fetched and not yet finished, the oldest included, over the channel port. A descriptor is read once. ``CONS_IDX`` advances by one, modulo ``RING_SIZE``, when the status record of the descriptor at ``CONS_IDX`` has its write response. Jobs finish strictly in ring order.

Clearing ``ENABLE`` stops fetching new descriptors. Jobs already fetched run to completion.

Descriptor layout
~~~~~~~~~~~~~~~~~

All fields are little-endian 32-bit words. Bytes 0x80 to 0xFF are not read. Bits outside every field are ignored, and so are the fields that the job's mode, U or waveform does not use (S, the Neumann terms, the initializer, ``ALPHA``, and the modulation codes and waveform bits of layers at or above U). The exception is ``CFG`` bits 31:18, which check 1 covers.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``CFG``
     - [4:0] U, [6:5] antennas (0: 16, 1: 32, 2: 64), [9:8] mode (0 exact, 1 adaptive, 2 approximate), [13:10] base-point spacing S, [15:14] Neumann terms, [16] initializer (0: scalar alpha, Initialization 1, 1: per-layer alpha, Initialization 2), [17] precoder export, [31:18] zero
   * - 0x04
     - ``JOB_ID``
     - echoed in the status record and the error log
   * - 0x08
     - ``ALLOC``
     - [8:0] first RB, [24:16] N
   * - 0x0C
     - ``NOISE``
     - [15:0] N0/Es mantissa (unsigned), [23:16] exponent (signed), value mantissa x 2^exponent in LSB^2 of H
   * - 0x10
     - ``TAU``
     - [15:0] promotion threshold tau, unsigned Q0.16
   * - 0x14
     - ``LLR_SCALE``
     - [15:0] LLR scale, unsigned Q4.12
   * - 0x18
     - ``MOD_LO``
     - 4 bits per layer for layers 0 to 7 (layer 0 in [3:0]): 0 QPSK, 1 16QAM, 2 64QAM, 3 256QAM
   * - 0x1C
     - ``MOD_HI``
     - the same for layers 8 to 15
   * - 0x20
     - ``WAVEFORM``
     - [15:0] one bit per layer, 1 for DFT-s-OFDM
   * - 0x24
     - ``ALPHA``
     - [15:0] fixed alpha of Initialization 1, unsigned Q2.14, read in approximate mode only. Zero selects the FADE paper's alpha^opt, computed per subcarrier. Initialization 2 does not read it
   * - 0x28, 0x2C
     - ``SMP_ADDR``
     - sample base, bits 31:0 then [7:0] bits 39:32
   * - 0x30
     - ``SMP_STRIDE``
     - bytes from one data symbol to the next
   * - 0x38, 0x3C
     - ``CHN_ADDR``
     - channel base
   * - 0x40
     - ``CHN_STRIDE``
     - bytes from one layer to the next
   * - 0x48, 0x4C
     - ``LLR_ADDR``
     - LLR base
   * - 0x50
     - ``LLR_STRIDE``
     - bytes from one layer's LLR buffer to the next
   * - 0x58, 0x5C
     - ``FAULT_ADDR``
     - fault map base
   * - 0x60, 0x64
     - ``STATUS_ADDR``
     - status record; bits 5:0 are ignored
   * - 0x68, 0x6C
     - ``SCRATCH_ADDR``
     - DFT-s-OFDM scratch base; bits 5:0 are ignored
   * - 0x78, 0x7C
     - ``PRECODER_ADDR``
     - precoder weight base; bits 5:0 are ignored

Words 0x34, 0x44, 0x54 and 0x70 to 0x74 are reserved and not checked.

Descriptor checks
~~~~~~~~~~~~~~~~~

The job queue checks every descriptor before any data traffic. The first failing check, in the order of this table, sets the detail byte of a ``BAD_DESCRIPTOR`` status. Such a job reads and writes nothing but its status record and adds an error log entry.

.. list-table::
   :header-rows: 1

   * - Detail
     - Check
   * - 1
     - ``CFG`` bits 31:18 are zero
   * - 2
     - antennas code is 0, 1 or 2
   * - 3
     - U is 1 to 16 and not above B
   * - 4
     - mode is 0, 1 or 2
   * - 5
     - S is 1, 2, 3, 4, 6 or 12 (checked in adaptive mode only)
   * - 6
     - Neumann terms are 1, 2 or 3 (checked in approximate mode only)
   * - 7
     - N is 1 to 273 and first RB + N is at most 273
   * - 8
     - every modulation code of layers 0 to U-1 is 0 to 3
   * - 9
     - every DFT-s-OFDM layer has N = 2^a 3^b 5^c with N at most 270
   * - 10
     - ``SMP_ADDR`` and ``SMP_STRIDE`` are multiples of 128
   * - 11
     - ``CHN_ADDR`` and ``CHN_STRIDE`` are multiples of 64
   * - 12
     - ``LLR_ADDR`` and ``LLR_STRIDE`` are multiples of 64, and ``LLR_STRIDE`` is at least 144 N Qmax, with Qmax the largest Qm of layers 0 to U-1
   * - 13
     - ``FAULT_ADDR`` is a multiple of 64

A descriptor that passes these checks but asks for a part the block does not contain completes with ``UNSUPPORTED`` and moves no data either. The parts are the IDFT (any DFT-s-OFDM layer) and the precoder export. ``CAPS`` tells which are built, and both builds contain the adaptive and approximate modes.

Memory layouts
--------------

Every complex value in memory is 32 bits: I in bits 15:0 and Q in bits 31:16, two's complement.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Address of one element
     - Element
   * - samples
     - ``SMP_ADDR + t SMP_STRIDE + 4 (k B + b)``
     - y of symbol t, subcarrier k, antenna b
   * - channels
     - ``CHN_ADDR + l CHN_STRIDE + 4 (k B + b)``
     - H of layer l, subcarrier k, antenna b
   * - LLRs
     - ``LLR_ADDR + l LLR_STRIDE + Qm_l (12 N t + k) + j``
     - signed 8-bit LLR of bit j of layer l at (t, k)
   * - fault map
     - ``FAULT_ADDR + 4 k``
     - 32-bit fault entry of subcarrier k
   * - status
     - ``STATUS_ADDR`` with bits 5:0 cleared
     - 128-byte status record
   * - DFT-s-OFDM scratch
     - ``S + 576 N l + 4 (12 N t + k)``
     - equalized symbol x~ of DFT-s-OFDM layer l at (t, k), 16-bit I and Q in the symbol scale, zero where the RE is erased (S is ``SCRATCH_ADDR`` with bits 5:0 cleared)
   * - precoder header
     - ``P + r (64 + 4 B U)``
     - 32-bit header of RB r (P is ``PRECODER_ADDR`` with bits 5:0 cleared)
   * - precoder weights
     - ``P + r (64 + 4 B U) + 64 + 4 (b U + i)``
     - exported weight of antenna b and layer i of RB r

For each RB the block reads one channel burst run per layer (12 B 4 bytes) and one sample burst run per data symbol (12 B 4 bytes). At 64 antennas above 8 layers each channel run is read as two runs of 6 B 4 bytes, one per half of the RB. Runs are split into bursts at 4 KB boundaries. Bit j of an LLR follows the bit order of 3GPP TS 38.211 sec. 5.1 for the layer's modulation, so bit 0 is the first bit mapped onto the symbol. A positive LLR favours the bit value 0. An erased LLR is zero.

The precoder export, when built, writes per RB the weights ``conj(H A^-1)`` of subcarrier 6 of the RB, so that they apply to the downlink channel H^T under TDD reciprocity.

Scratch is laid out like an LLR buffer of 4 bytes per RE with a layer stride of 576 N bytes, and only the rows of DFT-s-OFDM layers are written. A DFT-s-OFDM layer's LLRs use the LLR layout above with k as the time index of the transform's output, so they land in NR order like those of a CP-OFDM layer.

Every byte of the LLR buffers (U layers, 144 N Qm_l bytes each), of the scratch rows of DFT-s-OFDM layers (576 N bytes each) and of the fault map (48 N bytes) is written exactly once per job that completes with ``OK`` or ``WRITE_ERROR``. A job that ends with any other code may have written any part of them.

Precoder block
~~~~~~~~~~~~~~

A job with the precoder export bit set writes one block of ``64 + 4 B U`` bytes per RB, N blocks back to back from ``PRECODER_ADDR``, so every block starts on a 64-byte boundary. The block starts with a 64-byte header line, whose first word is the header below and whose other 60 bytes are zero. The weights follow antenna by antenna, and within an antenna layer by layer, each a complex value with 16-bit I and Q. The value of a weight is ``(I + jQ) 2^EW``, in the reciprocal of the channel's LSB, and ``doc/arithmetic.rst`` gives each bit.

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - 7:0
     - ``EW``
     - shared exponent of the RB's weights, two's complement
   * - 8
     - ``LOADED``
     - subcarrier 6 of the RB needed diagonal loading
   * - 9
     - ``FAILED``
     - the loaded factorization failed too. Every weight is zero and EW is 0
   * - 10
     - ``CLIP_CHANNEL``
     - a channel value of subcarrier 6 clipped
   * - 15:11
     -
     - zero
   * - 31:16
     - ``ZERO_COLUMNS``
     - layers with an all-zero channel column at subcarrier 6. Their weights are zero

Every byte of the N precoder blocks is written exactly once per job that asks for the export and completes with ``OK`` or ``WRITE_ERROR``.

Fault entry
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - 15:0
     - ``LAYERS``
     - layers flagged at this subcarrier
   * - 16
     - ``CLIP_SAMPLE``
     - a sample of some data symbol clipped. Every layer of those REs is erased
   * - 17
     - ``CLIP_CHANNEL``
     - a channel value clipped. Every layer is flagged and erased
   * - 18
     - ``ZERO_COLUMN``
     - some layer has an all-zero channel column. That layer is flagged and erased
   * - 19
     - ``LOADED``
     - the factorization needed diagonal loading. Every layer is flagged, and LLRs are kept
   * - 20
     - ``FAILED``
     - the loaded factorization failed too. Every layer is flagged and erased
   * - 21
     - ``PROMOTED``
     - the step of this subcarrier failed its residual test in adaptive or approximate mode, and the subcarrier was equalized with its own Cholesky inverse. ``LAYERS`` is not changed by it, and the LLRs are kept
   * - 31:22
     - 
     - zero

A clipped value is -32768 or +32767 in either I or Q. ``LAYERS`` includes a layer for ``CLIP_SAMPLE`` only when every data symbol of the subcarrier clipped.

Status record
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
   * - 0x00
     - ``JOB_ID``
   * - 0x04
     - [7:0] completion code, [15:8] detail, [31:16] ring index of the descriptor
   * - 0x08, 0x0C
     - failing address bits 31:0, then [7:0] bits 39:32 (zero when there is none)
   * - 0x10
     - [15:0] subcarriers with a non-zero ``LAYERS`` field, [31:16] REs with a clipped sample
   * - 0x14
     - [15:0] ``LOADED`` subcarriers, [31:16] ``FAILED`` subcarriers
   * - 0x18
     - [15:0] subcarriers with ``PROMOTED``, [31:16] zero
   * - 0x1C
     - clock edges from the one at which the descriptor's last read beat (``RLAST``) is accepted to the one at which the record is formed, saturating at 0xFFFFFFFF. On an idle write port ``AWVALID`` of the status write is first sampled high at the third edge after the record is formed
   * - 0x20 to 0x3F
     - zero
   * - 0x40 + 4 l
     - SINR sum of layer l, 0 for layers at or above U

The SINR sum of a layer adds the layer's post-equalization SINR in unsigned Q16.4 over every subcarrier of the allocation where that layer is not erased (``doc/arithmetic.rst`` defines each term). For a DFT-s-OFDM layer each of these terms is the layer's averaged SINR rho_bar, formed once from the allocation-averaged gain, so the mean SINR of such a layer is rho_bar. The mean SINR of the layer is the sum divided by 16 K. The sum cannot saturate, because 3,276 terms of 20 bits fit in 32 bits. Counts and sums are zero in a record whose code is not ``OK`` or ``WRITE_ERROR``.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0
     - ``OK``
     -
   * - 1
     - ``BAD_DESCRIPTOR``
     - a descriptor check failed (detail gives which)
   * - 2
     - ``UNSUPPORTED``
     - the descriptor asks for a part not built (detail 0)
   * - 3
     - ``ABORTED``
     - a read of the job returned SLVERR (detail 1) or DECERR (detail 2), or a read burst saw no beat for ``TIMEOUT`` cycles (detail 3). The address is the burst's start address
   * - 4
     - ``SEQUENCE_ERROR``
     - a read burst ended with a beat count different from its length (detail 1: RLAST early, 2: RLAST missing on the last beat), or a beat arrived for a tile that was not requested (detail 3). The address is the burst's start address for details 1 and 2, and zero for detail 3, because ingress sees the beat's tile and not its address. Every beat that the memory returns carries the route of the burst the block issued for its ID, so detail 3 cannot be caused at the ports and marks an internal fault
   * - 5
     - ``WRITE_ERROR``
     - a write of the job returned SLVERR or DECERR (detail 1, 2) or no response for ``TIMEOUT`` cycles (detail 3). The detail is the largest of the job's failed writes and the address is the start address of the job's first failed burst, as defined under Errors and aborts. Every write of the job was still issued
   * - 6
     - ``DESC_READ_ERROR``
     - the descriptor fetch failed (Errors and aborts). No status record is written, because the status address is unknown. The code appears in the error log only

Errors and aborts
-----------------

A read error, a read timeout or a sequence error aborts the job. The block issues no further reads for it, discards the beats of its bursts still in flight, drops every token of the job in every unit, and writes its status record once no unit holds any token of the job. Later jobs, whether already in flight or not, are not disturbed and complete normally. An aborted job's context is freed only after its status has its write response and no unit holds a token of the job, so its tag cannot be reused while any of its data is in flight.

A read burst that times out is counted as ended for its job, but its ID stays reserved until its response arrives, and that late response is discarded. A read burst whose final beat comes without ``RLAST`` is handled the same way: it ends for its job with ``SEQUENCE_ERROR`` detail 2, its ID stays reserved until a beat with ``RLAST`` arrives on that ID, and every beat up to that one is discarded. It then counts as a timed-out burst for the fatal port event below. Write address, write data and write response waits are timed out in the same way. A timed-out write response marks the job ``WRITE_ERROR`` and its ID stays reserved until the response arrives. When all 16 IDs of a port are reserved by timed-out bursts for ``TIMEOUT`` cycles, the port is unusable: the block logs a fatal entry, sets ``FATAL`` and halts. The fatal entry belongs to no job. It has code ``ABORTED`` for a read port and ``WRITE_ERROR`` for the write port, detail 3, job ID 0 and address 0, and it is logged once for each spell in which every ID stays reserved.

A write burst waits on the memory while its address is presented and not accepted, while a W beat of its own or of an earlier burst is presented and not accepted, and from the acceptance of its address and last beat until its response arrives. The wait restarts at the burst's address handshake and, until its last beat is accepted, at every W handshake. A burst whose wait reaches ``TIMEOUT`` cycles fails with detail 3. A held W beat therefore fails its own burst and every later burst whose data waits behind it, each ``TIMEOUT`` cycles after its own wait began, and a later burst whose address was accepted never fails before the burst that owns the beat. The first failed burst of a job is the one that failed first, and of bursts that fail in the same cycle the one whose address was issued first. A burst fails with its error response in the cycle after the response handshake, and with a timeout in the cycle its wait reaches ``TIMEOUT``. A read beat or write response that comes exactly ``TIMEOUT`` cycles after the handshake that started its wait may be taken or may time out. When a held W beat is the only fault, it is the burst that owns the beat.

While the queue is halted, for any of the reasons in this section, the block fetches no descriptor, starts no job from its context and queues no new write. Writes that the write manager had already queued before the halt are still issued on the port. A job that started before the halt goes on with its reads and its equalization, and its writes wait for ``HALT_CLEAR``. After an unusable port, software is expected to reset the block together with the memory system, because the reserved IDs are freed only by their late responses.

A descriptor fetch fails on an error response, a timeout, or an ``RLAST`` that comes early or is missing, and it leaves the descriptor's own fields unknown. Its ``DESC_READ_ERROR`` log entry has job ID 0, the descriptor's address and the detail of the failed read: 1 for SLVERR or an early ``RLAST``, 2 for DECERR or a missing ``RLAST``, 3 for a timeout. Details 1 and 2 therefore do not tell an error response from a broken ``RLAST`` here. The job then ends with code ``DESC_READ_ERROR``, an error log entry and a ``FATAL`` interrupt, and the queue halts without writing a status record, since no valid status address is known. ``CONS_IDX`` does not advance past that descriptor. Software repairs the ring, clears the halt and the block fetches the same descriptor again.

A status write that fails (error response or timeout) adds one error log entry and sets ``FATAL``, and the queue halts before the next job's first write. The entry has code ``WRITE_ERROR``, the detail of the status write (1 SLVERR, 2 DECERR, 3 no response for ``TIMEOUT`` cycles), the job ID and the status record's address (``STATUS_ADDR`` with bits 5:0 cleared). It takes the place of the entry that the job's own code would have added, so such a job adds exactly one entry whatever its code. The job sets neither ``DONE`` nor ``JOB_ERROR`` and does not count in ``JOBS_DONE``, because no status record was written. ``CONS_IDX`` advances past the failed job. Writing ``HALT_CLEAR`` resumes the queue.

Every error that ends a job with a code other than ``OK`` adds one error log entry with the code, detail, job ID and address. The log holds 16 entries. When it is full a new entry is dropped and the overflow bit is set.

Flags that do not end the job (clipping, zero columns, loading, failed factorizations) appear in the fault map and the status counts and never in the error log.

Ordering
--------

- Every write of job n is issued before any write of job n+1.
- The status record of a job is issued after every other write of the job has its write response or has timed out waiting for it, and status records are written in ring order. A timed-out response ends the wait, so the status record of such a job (``WRITE_ERROR``, detail 3) can be issued while that late response is still due. Exactly one status record is written per descriptor, except for a failed descriptor fetch as stated above.
- Within a job, the LLRs of one layer and symbol are written in subcarrier order. The order of writes across layers and symbols, and between LLRs and the fault map, is free.
- Precoder blocks are writes of their job like any other. They are issued before any write of the next job and have their write responses before the job's status record is issued. Their order against the job's other writes is free, and a failed precoder write ends the job with ``WRITE_ERROR``.
- When DFT-s-OFDM layers are built, no subcarrier of job n+1 retires from the job's last retired subcarrier until the last LLR of job n's transform pass has entered the packer, and the transform pass reads scratch only after every scratch write of the job has its write response or has timed out waiting for it. Scratch reads of the transform pass have priority over tile reads on the sample port.
- The transform pass runs the DFT-s-OFDM layers in ascending order and, within a layer, the data symbols in ascending order. A scratch read error or timeout aborts the job like any other read error, and its address is the start address of the burst that failed.
- The transform pass reads each scratch row as the sample-port beats that hold it, from the 128-byte beat holding the row's first byte to the beat holding its last byte. It cuts these beats into requests in order. A request ends at the row's last beat, after 16 beats, or where the count of beats requested since the pass began reaches a multiple of 32, whichever comes first. The read manager then splits a request at 4 KB boundaries, and each piece is one burst. A scratch write error ends the job with ``WRITE_ERROR``, and its transform pass still runs and writes every LLR of the job.
- Two jobs whose output buffers overlap leave the overlapping bytes in an unspecified state, because writes of different IDs may complete in any order.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``IRQ_STATUS`` write of 1 in the cycle an event sets the same bit
     - the bit stays set
   * - ``ERRLOG_POP`` in the cycle a new entry arrives
     - both take effect. A full log accepts the new entry because the pop frees a place. A pop of an empty log does nothing, and the new entry stays in the log
   * - error log entries from several units in one cycle
     - all are logged, in a free order
   * - ``PROD_IDX`` written while a fetch is in progress
     - the new value is used from the next cycle
   * - a descriptor fetch and a channel tile read both ready to issue
     - they alternate, so both progress
   * - a second error on a job already aborted
     - ignored. The first error sets the code, detail and address
   * - a write error and a read error on the same job
     - the read error's code wins, because the job is aborted
   * - ``ENABLE`` cleared while descriptors are being fetched
     - fetches already issued complete and their jobs run

Cycle bound
-----------

Every job completes within

``T = 4000 + 4 (Lr + Lw) + 3 K c``

cycles of its descriptor's arrival, with Lr the read latency and Lw the write response latency of the memory in cycles, and c the per-subcarrier interval of the slowest unit:

``c = max( B/2, ceil(B (U (U+1)/2 + 12 U) / lanes), 3 U, C(U), E )``

C(U) is the Cholesky engine's interval per subcarrier: 33 cycles for U up to 8 and 82 cycles for U from 9 to 16. E is the small-matrix engine's interval per subcarrier, with ``P = ceil(U^2/8) + ceil(U (U+1)/16)`` for U up to 8 and ``P = ceil(U^2/4) + ceil(U (U+1)/8)`` above, the array cycles of one step:

.. list-table::
   :header-rows: 1

   * - Mode
     - E
   * - exact
     - ``12 ceil(U/4) + U``
   * - adaptive
     - ``12 ceil(U/4) + U + P``
   * - approximate, K terms
     - ``max( 36 + 4 U, 12 ceil(U/4) + U + K P )``

The factor 3 covers ready withheld on up to 10% of cycles and pipeline fill. A job with D DFT-s-OFDM layers adds its transform pass,

``T_pass = 3 (12 D (M + 32) + 8 M) + 4 (Lr + Lw)``

cycles with M = 12 N, for twelve rows per layer at one point per cycle, a fixed cost per row, the fill of the IDFT and the latencies of the fence, the scratch reads and the last LLR writes. A job that waits behind an earlier job counts from the earlier job's completion. The testbench checks this bound for every job.
