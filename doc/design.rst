Keatite-MUD design
==================

The block is a chain of units joined by SystemVerilog interfaces with modports. Every token carries a 2-bit job tag, the index of the job's entry in the four-entry context table, and units read job parameters from that table by tag. Jobs flow in ring order and each unit switches jobs at tile or subcarrier boundaries.

.. code-block:: text

   APB --> kt_regs <--> kt_job_queue --ctx--> (every unit)
                          |  desc reads        ^ done
                          v                    |
   chn AXI <-- kt_dma_rd <-- kt_rd_arb <-- kt_tile_fetch --tile--> kt_ingress
   smp AXI <-- kt_dma_rd <---------------------'                  |  ^ beats
                 '------------------------------------------------'  |
   kt_ingress --sc--+--> kt_gram --mat--> kt_bp_sched <--> kt_chol
                    |                       |  ^
                    | H                 mat |  | step results
                    v                       |  |
               kt_precoder <------X---------+  |
                    |                       v  |
                    |                     kt_sme --re--> kt_dfts_mux --> kt_demap --llr--> kt_pack --> kt_dma_wr --> wr AXI
                    |                       |  (tap)      ^ transform beats           |  ^  ^
                    |                       |             |                     fence v  |  |
                    |                       +------> kt_dfts_pass + kt_idft <---------'  |  |
                    |                       |   scratch reads on the sample port, first   |  |
                    |                       '-------------stat--------------------------'  |
                    '--------------------------------prec------------------------------------'

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``kt_regs``
     - APB4 registers, interrupt status and enable, error log, ID and capability registers
   * - ``kt_job_queue``
     - descriptor fetch and checks, context table, job order, aborts, completion and consumer index
   * - ``kt_tile_fetch``
     - per RB, announces the tile to ingress, then one channel read per layer and one sample read per data symbol. At 64 antennas above 8 layers, the tile is announced and read in two halves
   * - ``kt_rd_arb``
     - shares the channel port between descriptor fetch and channel tiles, alternating, and the sample port between the transform pass and sample tiles, with the pass first
   * - ``kt_dma_rd``
     - AXI4 read manager, 16 bursts outstanding, 4 KB splitting, error, timeout and abort handling
   * - ``kt_dma_wr``
     - AXI4 write manager, 16 bursts outstanding, 4 KB splitting, error and timeout handling
   * - ``kt_ingress``
     - tile buffers, block-floating-point exponents, clip and zero-column flags, beat and tile checks, subcarrier stream
   * - ``kt_gram``
     - Gram matrix with regularization, matched filter, layer scaling and renormalization
   * - ``kt_bp_sched``
     - subcarrier window, base points, step and Cholesky dispatch with result space reserved, promotion, in-order feed of the small-matrix engine
   * - ``kt_chol``
     - factorization, reciprocal square root, inversion of L and explicit inverse, loading and retry, subcarriers interleaved
   * - ``kt_sme_top``
     - small-matrix engine: the equalization and step streams on one shared array of 64 complex MACs
   * - ``kt_sme``
     - equalization stream of the small-matrix engine: equalization, gain, SINR and LLR scale per layer, fault entry per subcarrier
   * - ``kt_sme_step``
     - step stream of the small-matrix engine: initial inverse from a base or an initializer, residual, weighted norm and test, Neumann terms
   * - ``kt_demap``
     - max-log LLRs with NR Gray mapping, rounding, saturation and erasure
   * - ``kt_pack``
     - LLR gather and write, fault map, status record, write ordering
   * - ``kt_idft``
     - transform-precoding IDFT of one (layer, symbol) row, every NR DFT-s-OFDM length up to 3,240 points
   * - ``kt_dfts_pass``
     - transform pass of a job's DFT-s-OFDM layers: averaged gain and SINR, scratch row reads, ``kt_idft`` and transform beats
   * - ``kt_dfts_mux``
     - demapper input, transform beats ahead of SME beats, one whole beat at a time
   * - ``kt_precoder``
     - precoder export: ``conj(H A^-1)`` of subcarrier 6 of every RB as a block of 64-byte lines
   * - ``kt_prec_chan_tap``, ``kt_prec_inv_tap``
     - copy H and the inverse of subcarrier 6 of every RB of a job with the export bit from the Gram and small-matrix links, and hand them to the precoder in pairs

Links
-----

All links are valid/ready handshakes unless stated otherwise, and every unit that stalls keeps its outputs stable.

.. list-table::
   :header-rows: 1

   * - Link
     - From, to
     - Content and order
   * - ``kt_ctx_if``
     - job queue, all
     - context table, ``valid``, ``abort`` and first error per tag. ``abort`` is set by the first read error, timeout or sequence error of the job and stays set until the context is freed
   * - ``kt_job_if``
     - job queue, tile fetch and packer
     - job starts in ring order. The packer sees every job, tile fetch only jobs with data. A job reaches the packer no later than tile fetch. The packer's start carries the job's count for status word 0x1C, which the queue starts when the descriptor's last beat arrives and the packer continues. An offered start may be withdrawn without a handshake only when the queue halts, and it is offered again after ``HALT_CLEAR``
   * - ``kt_rd_if``
     - tile fetch or job queue, DMA
     - a request of 1 to 256 beats with a route (tag, destination, tile, row, first beat). The DMA returns each beat once with the route's beat index counting up, in any order between requests. Beats of aborted jobs and of bursts with an error are dropped and never returned. Responses have no ready
   * - ``kt_tile_if``
     - tile fetch, ingress
     - announces a tile (tag, RB index, last of job) before any of its reads. Acceptance reserves the whole tile's buffer space: U channel rows of 3B/4 beats and 12 sample rows of 3B/8 beats. A tile of 64 antennas above 8 layers is announced twice, first with ``upper`` low for beats 0 to 23 of each channel row and every sample row, then with ``upper`` high for beats 24 to 47 of each channel row. The second announcement follows the first with no other in between. Once the job is aborted, the second announcement is accepted and reserves nothing
   * - ``kt_err_if``
     - DMA, ingress, job queue
     - one event per error, with code, detail and address. ``fatal`` means the port is unusable
   * - ``kt_sc_if``
     - ingress, Gram array
     - per subcarrier B/2 beats, antenna pairs in order, values already shifted by the exponents. Subcarriers of a job in order, jobs in ring order
   * - ``kt_mat_if`` (gram)
     - Gram array, scheduler
     - per subcarrier U rows of A' (row i holds A'_ij for j >= i, zero elsewhere), then 12 rows of Y (row t holds Y_it), ``last`` on the final row
   * - ``kt_mat_if`` (chol request)
     - scheduler, Cholesky engine
     - U rows of A' with the window slot
   * - ``kt_mat_if`` (chol response)
     - Cholesky engine, scheduler
     - U full rows of X, the exponent xe and the loaded and failed flags, with the slot. Completions may return in any slot order. ``ready`` is always high, because result space is reserved before issue
   * - ``kt_step_if`` (step request)
     - scheduler, step engine
     - per subcarrier U rows of A'_w as on the Gram link, then in adaptive mode U full rows of the base inverse X'_c with ``base`` set, ``last`` on the final row. The information carries the Gram information of w, the base's layer exponents, channel exponent eH, inverse exponent and flags, the mode and K, with the window slot
   * - ``kt_mat_if`` (step response)
     - step engine, scheduler
     - one response per request, in request order, also for an aborted job: U full rows of X_w with ``pass``, xe_w and b2, or a single row with ``pass`` low. ``ready`` is always high, because inverse-store space is reserved before the request is sent
   * - ``kt_mat_if`` (sme)
     - scheduler, small-matrix engine
     - per subcarrier in subcarrier order, U rows of X then 12 rows of Y, with the complete equalization information (``promoted`` and the step error b2 included)
   * - ``kt_re_if``
     - small-matrix engine or transform pass, demapper (through ``kt_dfts_mux``)
     - four layer-REs per beat: per subcarrier, per symbol, layers 4g to 4g+3. ``job_last`` marks the job's final beat. Transform beats have ``transform`` set and carry four time points of one layer and symbol
   * - ``kt_dfts_if``
     - packer and transform pass
     - the fence pulse per DFT-s-OFDM job to the pass, and one averaged SINR pulse per DFT-s-OFDM layer back to the packer
   * - ``kt_hold_if``
     - transform pass, scheduler
     - one pulse per job when the pass's last LLR has entered the packer
   * - ``kt_llr_if``
     - demapper, packer
     - LLRs in the order of ``kt_re_if``, with ``transform`` passed on. A lane of a DFT-s-OFDM layer on a retirement beat carries x~ in bytes 3:0 instead of LLRs
   * - ``kt_stat_if``
     - small-matrix engine, packer
     - one record per subcarrier in order: fault entry, per-layer SINR and its validity, clipped RE count
   * - ``kt_wr_if``
     - packer, DMA
     - requests in order, data beats in request order, one completion per request (``b_detail`` zero for OK)
   * - ``kt_done_if``
     - packer, job queue
     - one pulse per status record once its write response arrived, no ready
   * - ``kt_sc_if`` (precoder)
     - channel tap, precoder export
     - as into the Gram array, subcarrier 6 of each RB only. Only the tag and subcarrier of ``flags`` are set
   * - ``kt_mat_if`` (precoder)
     - inverse tap, precoder export
     - the U rows of X of subcarrier 6 of each RB as on the small-matrix link, ``last`` on row U-1, no Y rows
   * - ``kt_prec_if``
     - precoder export, packer
     - the lines of each RB's precoder block in order, header line 0 first, with tag, RB index and ``last`` on the block's final line

Busy and draining
-----------------

Each unit drives ``busy_tag``, one bit per tag, high while it holds any token of that job, its output register included. A unit's count of held tokens changes on the clock edge of the handshake that moves a token, so a token moving between two units is always counted by one of them. Tile fetch is busy for a job from its start until its last read is issued or the job is aborted. A DMA read manager is busy for a job while a request of the job waits or any of its bursts is outstanding and not timed out. The scheduler's bit covers tokens inside the Cholesky and step engines, because a slot stays in the window until every result it is owed has returned.

When a job is aborted every unit drops its tokens. The packer writes the aborted job's status when the OR of all ``busy_tag`` bits for the tag is low and its own writes of the job have completed. The job queue frees the context after the status write completes, so a tag is never reused while any of its tokens is in flight.

Shared blocks
-------------

.. list-table::
   :header-rows: 1

   * - Block
     - Behaviour
   * - ``kt_rsqrt``
     - 6 cycles of ``en``, input with bits 17:16 not both zero, Q1.17 result within 24 LSB (relative 9.0e-5) of the exact value (``make test-common_recip``)
   * - ``kt_recip``
     - 5 cycles of ``en``, input with bit 17 set, Q0.18 result within 5 LSB (relative 1.9e-5) (``make test-common_recip``)
   * - ``kt_lzc``
     - leading-zero count, WIDTH for a zero input
   * - ``kt_ram_sp``
     - read latency one cycle, no reset of the storage. Up to 4,096 bits in flops, above that ASAP7 fakeram7 tiles under ``KT_RAM_MACROS``, of the macro that tiles the array in the least area with its halo (``kt_ram_pkg::best_macro`` on the wrapper's macro table). An address past ``DEPTH`` reads zero. The row select of a tiling is padded to a power of two with rows that read zero, so the 26 rows of an IDFT bank have a select of 32
   * - ``kt_ram_1r1w``
     - as above with fakeregfile tiles. A read of the address written in the same cycle returns the old word
   * - ``kt_fifo``
     - first-word fall-through, one cycle from push to ``out_valid``, ``in_ready`` exactly when ``count < DEPTH``. Above 4,096 bits a ``kt_ram_1r1w`` with a two-entry output stage
   * - ``kt_skid``
     - two entries, registered ``in_ready``
   * - ``kt_grant``
     - two-to-one grant that keeps an offered request until it is taken, alternating or with the first requester ahead (``kt_rd_arb``, ``kt_dfts_mux``)

When ``en`` is low every stage of the two arithmetic blocks holds. Their tables are generated by ``rtl/common/gen_tables.py``.

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks listed in ``dv/formal/formal.mk``. A unit under proof sits in a harness in ``dv/formal`` whose free inputs play its neighbours under the rules of their links. Each proved property is also a concurrent assertion in the unit's bound checker, so the simulations check it too. Every ``.sby`` file states its sizes, its depth and what it leaves out, and a bounded task whose properties hold to its depth reports ``PASS to depth N``. The FIFO, skid buffer, read arbiter, register block and job queue have their own tasks. The read manager's burst table and the scheduler's reassembly are proved at small sizes, because these are the places where simulation misses ordering faults most easily.

The read manager (``dma_rd``) runs with four IDs, 128-bit beats, requests of 1 to 4 beats and a ``TIMEOUT`` of 3 cycles. Its subordinate takes addresses and returns beats after any delay, in any order between IDs, with ``RLAST`` on each burst's final beat and any response code. The harness follows each request through its bursts, so it knows the route and data of every beat, and counts the quiet cycles of every burst from its address, the address handshake and each beat. The manager restarts its timer a cycle after a beat, so a burst quiet for ``TIMEOUT`` cycles may have timed out and one quiet for ``TIMEOUT`` + 1 cycles has. Task ``dma_rd:bmc`` holds the properties below to depth 16, and ``dma_rd:cover`` drops a late beat at step 10 and reuses that burst's ID at step 12.

.. list-table::
   :header-rows: 1

   * - Property
     - Holds that
   * - ``a_ar_continues``
     - every address continues its request, and no burst runs past the request's end
   * - ``a_request_issued``
     - a request is issued whole before the next is taken, unless its job was aborted
   * - ``a_ar_id_free``
     - an ID is reused only after the final beat of its previous burst, also when that burst timed out
   * - ``a_rsp_expected``
     - every delivered beat is an error-free beat of an outstanding burst, with that beat's route and data
   * - ``a_beat_delivered``
     - every error-free beat of a burst that was never quiet for ``TIMEOUT`` cycles is delivered, unless its job is aborted
   * - ``a_late_dropped``
     - no beat of a burst that was quiet for ``TIMEOUT`` + 1 cycles is delivered

The scheduler (``sched``) runs with four slots, a window of 20 words, four inverse-store entries, one or two layers and one Y row per subcarrier (``Symbols``, 12 by default), and every job takes one of the three modes with S of 1 to 3. The Cholesky engine, the step engine and the SME are free responders. Cholesky completions start in any slot order after any delay, one per request. Step responses leave in request order after any delay, U rows with ``pass`` or one row without. The first lane of every Gram row, Cholesky row and step row carries a tag naming its subcarrier, source and row, and all other data is left out, so the proof follows tags and not values. Four slots are the fewest that work with one Y row. The feed starts the oldest slot again if that slot's last row is still in the 4-row SME FIFO when the feed comes round to it, which the other slots prevent only while they hold at least four rows between them. With 12 Y rows a single other slot does, but with two slots whose subcarriers have two rows each the proof finds the stale rows sent again. The proof is split into tasks, because a deep run with every choice free does not finish in its budget:

.. list-table::
   :header-rows: 1

   * - Task
     - Environment
     - Depth
     - Reached within the depth
   * - ``sched:bmc``
     - every mode, aborts of every tag, stalls on every link
     - 22
     - a full window (step 16) and the first stepped subcarrier retired (step 21), as the cover tasks show under rules that are a subset of these
   * - ``sched:promote``
     - approximate jobs of one layer, no abort, no pause on the Gram link, request links never stalled
     - 30
     - the first promoted subcarrier retired with its Cholesky inverse (step 29, ``sched:cover_promote``)
   * - ``sched:progress``
     - exact jobs, no abort, no pause on the Gram link, fair engines and SME
     - 33
     - a gap of 23 cycles between retirements (with a bound of 22 the task fails at step 28)
   * - ``sched:cover_abort``
     - exact jobs, aborts of tags 0 and 1
     - 26 (cover)
     - a subcarrier of the next job retired after an abort (step 24)

.. list-table::
   :header-rows: 1

   * - Property
     - Holds that
   * - ``a_sme_row``
     - the SME gets each subcarrier's U rows of X and then its Y rows, with ``last`` on the final row, and X comes from the subcarrier's own inverse: its step result when the step passed, otherwise its Cholesky result
   * - ``a_sme_promoted``
     - ``promoted`` is set exactly for subcarriers whose step failed
   * - ``a_retire_order``
     - subcarriers retire in the order they entered, and only those of an aborted job are passed over
   * - ``a_retire_once``
     - no subcarrier retires twice, and none retires before it entered
   * - ``a_chol_once``, ``a_chol_rows``
     - a subcarrier goes to the Cholesky engine at most once, with its U rows in order
   * - ``a_step_once``, ``a_promoted_chol``
     - a subcarrier is stepped at most once, and a stepped subcarrier goes to the Cholesky engine only after its step failed
   * - ``a_progress``
     - while a subcarrier of a live job has all its rows in and has not retired, some subcarrier retires or is dropped within every 27 cycles (task ``progress``), so a waiting subcarrier, with at most three ahead of it in the four slots, retires within 108 cycles

In ``progress`` the engines start an owed response within 2 cycles and send its rows back to back, and the request links and the SME withhold ready for at most 2 cycles. The first subcarrier has all its rows in at step 4, so a gap of 27 cycles behind it falls within the depth, and a stall of the scheduler is caught. With a bound of 22 the task fails at step 28 with a gap of 23 cycles, so the worst gap within the depth lies between 23 and 26 cycles.

The bound checker ``kt_bp_sched_chk`` asserts the same rules in every simulation: subcarriers leave the SME link in the order they entered, passing over only those of an aborted job (``a_retire_in_order``), each gets at most one Cholesky request and one step, a stepped subcarrier reaches the Cholesky engine only after its step failed, and ``promoted`` marks exactly the subcarriers whose step failed. Its ``a_retire_gap`` counts only cycles in which no engine owes a result and no link is stalled, and allows 1,024 of them, far more than the scheduler needs. That X comes from the subcarrier's own inverse needs the tags of the proof, and ``make test-sched`` checks it by value.

The checker ``kt_dma_rd_chk`` asserts the read manager's rules with the same burst model and any ``TIMEOUT``. A change of ``TIMEOUT`` leaves the bursts in flight unjudged.

The step storage (``step_store:bmc``) is proved to depth 10 for P. The harness follows one entry of row 4, the first row that reuses a line register, with its column and buffer free. It checks that every read of that row or column on either port returns the value last written to the entry before its row went to the buffer (``a_pass_read_back``, ``a_out_read_back``), and that rows go to the banks one per cycle as they finish (``a_p_rows_written``). Entries are written at random under the line and term rules of ``kt_sme_step_chk``. Only the followed entry carries a value, which is compared at four of its bits. Synthesis may return anything for a read past the end of an array, while the simulators wrap the index, so the task lets such a read return any value. Other rows, R', W and reads in the cycle their row is written are left out. ``kt_sme_step_store_chk`` asserts the same three properties in every simulation, on every entry and at full width, together with the rules that the harness assumes of the compute side and the read ports.

``make formal`` passes its 23 tasks, and ``.ci/run`` runs it beside the other checks. The proofs have these limits:

- The scheduler proofs are bounded and split by environment. With every choice free the proof reaches depth 22, which holds no promoted retirement. Promotion is proved only for approximate-mode jobs of one layer with request links that never stall, retirement after an abort is covered and not asserted, and progress is proved only for exact-mode jobs without aborts, with the engines and the SME answering within 2 cycles.
- No unbounded proof of either unit closed. ``abc pdr`` ran for minutes past depth 24 without a result.
- The read manager's proof leaves out wrong ``RLAST``, changes of ``TIMEOUT``, the contents of error events and the port timeout. The scheduler proofs leave out matrix and Y values, the information words, rows above 8 layers, the transform-pass hold and resets after the first.
- ``kt_bp_sched`` refuses at elaboration the sizes at which the proof found the feed sending a freed slot's stale rows again, so no build can reach that case.

Unit notes
----------

Tile DMA
~~~~~~~~

Each read manager keeps 16 bursts outstanding, one ID each, and splits requests at 4 KB boundaries. A burst's timer starts when it is allocated and restarts at the address handshake and at every beat. A burst that times out ends for its job, keeps its ID until its late response has arrived and is then discarded. A burst whose final beat lacks ``RLAST`` is marked late in the same way, so its ID is not issued again while the memory may still send beats on it. The write manager issues addresses in request order and data in address order, and a burst's timer runs only while it waits on the memory and restarts at its address handshake. It posts a ``WRITE_ERROR`` event with the burst's start address for every failed data burst and holds that request's completion until the event is taken. Events wait in the burst table and are taken at most one per cycle in the order the bursts failed, and of bursts that failed in the same cycle the one issued first is taken first. The job queue keeps the address of a job's first event, so this order puts the job's first failed burst into its error record. A single 16 x 16 order matrix holds both orders. Failed bursts stand in it ahead of the running ones, in failure order, and the running bursts stand in issue order. A burst that fails moves behind the waiting failures and ahead of every running burst, and the bursts that fail in one cycle keep their issue order among themselves. Bursts behind a held W beat often expire in the same cycle as the burst that owns it, and the owner then goes first because it was issued first. Each manager issues at most one address every two cycles, which costs nothing for bursts of two beats or more. Both managers raise the fatal port event through ``kt_dma_port_timeout``, which counts ``TIMEOUT`` cycles while every ID is held by a timed-out burst and fires once per such spell. Tile fetch announces the next tile, or the second half of a split tile, once every read of the current one is issued.

Ingress and Gram array
~~~~~~~~~~~~~~~~~~~~~~

The tile buffers have three slots of three banks each, 1,152 channel beats and 864 sample beats in all, so three tiles of (64, 8) are in flight. A 64-antenna tile above 8 layers takes two channel banks, each holding six subcarriers of every layer, and the banks are managed as half-tile pages:

- The first announcement of such a tile takes a slot and one channel bank, and the second takes the next bank.
- Each bank counts its own channel beats. The stream starts the first half once its bank and the tile's samples have landed, without waiting for the second half.
- The first bank is freed once its half has been streamed, and the second with the tile.

Three halves are therefore in flight at 16 layers. A beat of the second half that arrives before its bank is reserved is a sequence error. A tile dropped by an abort returns only the banks that it still holds. The Gram array buffers a whole subcarrier in two operand banks and spends every cycle on Lanes/B products, each summed over all antennas in a pipelined adder tree. Each beat of the link is registered before it is written into the banks, so that the handshake does not enable the banks in the cycle it is taken. Three result banks let rounding and output of one subcarrier overlap accumulation of the next. The result store is split into four parts of four columns, and each part has its own register for the write address, which is formed one cycle ahead from the token that the adder tree is about to finish. It takes 33 cycles per subcarrier at (64, 8), 41 at (32, 16) and 82 at (64, 16) with 256 lanes, every lane busy (``make test-gram``).

Scheduler
~~~~~~~~~

The window is a ring of 288-bit words that holds each subcarrier as two information words and its A' and Y rows, 64 slots at up to 8 layers and 32 at 16. Even and odd words sit in two banks, so two of its three readers (the feed, the Cholesky request reader and the step reader) can read in the same cycle. Each bank holds 1,024 words, of which the window uses 928, so that no bank address can select a macro row that does not exist. The write address of the window comes straight from two register copies, one for the banks and one for the next-word adder, because it reaches the address pins of every window macro. The copies are loaded a cycle ahead from the next state of the holding register. Every slot gets one of three kinds when it is allocated. A counter that restarts at subcarrier 0 of the job gives the offset within the group of S subcarriers, and the base point is the one at offset floor(S/2).

.. list-table::
   :header-rows: 1

   * - Kind
     - Where
     - Inverse
   * - base
     - exact mode, and offset floor(S/2) in adaptive mode
     - its own Cholesky inverse, which is also the base inverse of its group
   * - step
     - every other subcarrier in adaptive mode
     - one step from the group's base inverse, or its own Cholesky inverse when the step fails
   * - initializer
     - every subcarrier in approximate mode
     - K terms from the initializer, or its own Cholesky inverse when the step fails

The inverse store has 256 rows. An inverse of up to 8 layers takes an entry of eight rows and a wider one an aligned pair of them, so the store holds 32 inverses at up to 8 layers and 16 above.

The decision to invert sits in one place (dispatch), which visits the slots in window order. The first slot of a group reserves the group's inverse-store entry, and the base later writes its Cholesky inverse there. A base is handed straight to the Cholesky request reader, so base inverses are computed well ahead of the steps that need them.

Steps leave in window order too. A step slot waits until its group's entry holds the base inverse, and every step reserves an entry of its own and space in the step result buffer before it is sent. The step reader then sends the info words and A' rows from the window and, in adaptive mode, the U rows of the base inverse from the store, with the base's exponent, flags, layer exponents and channel exponent kept beside the entry. A passing step writes its rows into the slot's own entry. A failing step puts the slot into the promotion queue, whose 64 places cover every slot. The Cholesky request reader serves that queue ahead of new bases, so a promoted subcarrier gets its own inverse into the entry it already holds and is fed with ``promoted`` set.

The feed sends the SME each subcarrier in window order once its inverse is in the store, with the exponent, flags and step error of that inverse. Entries are freed as follows:

- An own entry is freed once the feed has read its last X row.
- A group entry is freed with the group's last subcarrier, so it outlives the base slot when the base is not last.
- An abort can end a group early, so the group entries of an aborted job are freed once the job has no slot left in the window.

We keep every wait one way, so no cycle can form between the window, the store and the engines:

- The Gram side waits only for window space, which the feed returns.
- Dispatch waits only for a free entry, and a base also for the Cholesky request reader. A group entry is taken only when a free pair of entries remains, unless every dispatched slot has already been stepped, so group entries of later groups never take the last entry from the oldest step.
- A step waits only for its base inverse, the step reader, an entry and result-buffer rows. The base was dispatched earlier in window order, entries come free as older slots leave, and buffer rows come back as results are written.
- Both engines find their result space reserved. The Cholesky response has priority on the store's write port, and step rows wait in the 32-row buffer, whose rows are reserved when the request is sent, so the step response never waits either.
- The feed waits only for the inverse of the subcarrier at its head.

The bound checker (``kt_bp_sched_chk``) asserts each of these waits. ``make test-sched`` fills the window with SME output held off and every step failing, at 8 and 16 layers in both modes, and checks that everything drains in order. Slots whose job is aborted are dropped in window order once no engine owes them a result.

``make test-sched_sme`` runs the scheduler against ``kt_sme_top`` at 64 antennas, first at 8 and then at 16 layers. The Gram side sends jobs whose ingress and Gram outputs come from the bit-true model, on channels with a delay spread, and the Cholesky side answers each request with the model's inverse of the A' it carried, after 15U to 25U cycles and with at most 15 requests in flight. Every mode runs as two jobs back to back, each longer than the window: exact, adaptive at S = 12, 6, 4 and 3, approximate with K = 1, 2 and 3 and both initializers, and adaptive with tau = 0, which promotes every step. Each pair runs once with the RE sink always ready and once under stress, with gaps on the Gram link, ready withheld at random on the RE and record links and the RE sink held off for 1,500 cycles. A last phase aborts one job after three of its subcarriers have retired and another halfway through its Gram rows. The test compares the step requests and results, the promotion decisions, the inverses and information on the SME link and every beat and record bit for bit with the model, whose own job flow gives the same equalized symbols and step results. A subcarrier must retire exactly once and in order, a cycle watchdog ends a hung run, and so does any stretch of 4,000 cycles without a handshake on any link while outputs are owed. With the RE sink always ready it measured these rates from the eighth retirement of the first job to the end of the second (``SEED=1``):

.. list-table::
   :header-rows: 1

   * - Mode
     - (64, 8), cycles per subcarrier
     - (64, 16), cycles per subcarrier
   * - exact
     - 24.0
     - 58.0
   * - adaptive, S = 12 and 6
     - 27.7
     - 136.6
   * - approximate, K = 1
     - 56.6
     - 145.5
   * - approximate, K = 2
     - 57.2
     - 187.0
   * - approximate, K = 3
     - 65.0
     - 253.2
   * - every step promoted
     - 27.4
     - 139.0

In adaptive and approximate mode the figures depend on how many steps pass. At 16 layers in exact mode the SME takes 48 cycles per subcarrier alone (``make test-sme_step``), but the pair takes 58.0 even with the Cholesky side answering within 4 cycles (``+chol_latency=4``). The SME link then stands idle in 53% of cycles and the Gram link is refused in 50%, while at most four subcarriers are inside, so the scheduler's intake sets the rate. The figure equals the 58 window words of a slot at 16 layers, which points to one window word written per cycle. At (64, 16) the Gram array's 82 cycles per subcarrier hide it, but at (32, 16), where the Gram array takes 41, the scheduler would set the rate of an exact job.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kt_bp_sched``
     - slot table, kinds, dispatch, step order, promotion queue, busy
   * - ``kt_sched_input``
     - Gram rows into newly allocated slots
   * - ``kt_sched_chol_reader``
     - Cholesky requests from the window
   * - ``kt_sched_step_reader``
     - step requests from the window and the store
   * - ``kt_sched_store``
     - inverse store, entry information, Cholesky and step results, step result buffer
   * - ``kt_sched_entries``
     - entry reservation and release
   * - ``kt_sched_ports``
     - window banks, sharing of the window and store read ports
   * - ``kt_sched_feed``
     - in-order feed of the SME

The step result buffer holds 32 rows of 640 bits beside the inverse store, because Cholesky and step results share the store's one write port and the step response has no ready. The entry information beside the store (exponents, flags, step error, layer and channel exponents) is kept in flops for 32 entries. The window's two banks serve the feed, the Cholesky request reader and the step reader, at most one reader per bank and cycle, so two readers whose next words share a parity wait for each other. In adaptive mode at S = 12 that is about 24 words per subcarrier at 8 layers and 60 at 16, against 33 and 82 cycles of the Gram array. Full promotion needs 34 and 94 words.

Promotion at the end of a job
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A promoted subcarrier holds its inverse-store entry from its step through its Cholesky inverse until the feed reads it, about 330 cycles at 8 layers (about 90 in the step engine and 250 in the Cholesky engine). The step reader sends one request at a time. In ``top_promotion_rate``, a 24-RB adaptive job at 64 antennas and 8 layers with every step promoted, it starts a step every 35.9 cycles on average, in pace with the Gram array, and at the end of the job the step engine holds it back, not the window. The Gram array delivers the subcarriers at the same pace as in exact mode, so the whole loss lies in the job's last group, whose base arrives five subcarriers before the job's last subcarrier. The figures of this section were read from a trace of ``make test-top_promotion_rate``, with times counted from the arrival of the job's last subcarrier:

.. list-table::
   :header-rows: 1

   * - Event
     - Cycles
   * - Cholesky inverse of the last base in the store
     - 139
   * - first step of the group sent
     - 140
   * - last of the 11 steps failed, at the step engine's 26.8 cycles per request (before the shared array, which takes 27.0 per request alone)
     - 511
   * - its Cholesky inverse in the store
     - 767
   * - last subcarrier fed to the SME (299 in exact mode)
     - 792

The group's 12 subcarriers leave in order at 24 cycles each once their inverses are known, so the last one leaves 12 x 24 cycles after the base inverse at the earliest, even with no step latency and every promoted inverse ready in advance. The scheduler's own handshakes in this chain take at most about 25 cycles.

Cholesky engine
~~~~~~~~~~~~~~~

The Cholesky engine has five cores of 16 complex MAC lanes. Each core interleaves three matrices and a spare input buffer, runs the factorization and substitution chains side by side, and hands finished inverses to a four-entry completion queue, so inverses leave in completion order. Up to 20 matrices are in the engine, and the scheduler's 16 inverse-store entries bound that further.

Reads by a core, unit or context index go through copies padded with zeros to a power of two (8 cores, 16 units, 4 contexts), because five cores, 15 units and three contexts leave codes of the index unused. The padding adds no register, and the checkers assert that no index reaches it.

A MAC lane takes six cycles from its operands to the finished sum. Each 26 x 26 product is formed from four 13 x 13 products of the halves of its operands, and each of the four complex partial products has its own copy of both operand registers. The low-by-low and high-by-high products do not overlap, so the next stage joins them and adds the two cross products to them. The step's sum is kept in carry-save form (sum and carry words) so that no carry chain sits in the accumulation loop, and two half-width adder stages resolve it.

A chained step starts ``MacLatency`` plus one plus the tail latency after its predecessor. The factorization tail takes 11 cycles and the substitution tail 3, so consecutive columns of L start 18 cycles apart and consecutive rows of M 10 cycles apart. Both tails split both operands of their wide products in two, so that no product is wider than 17 x 9 bits (factorization) or 16 x 12 bits (substitution). Two of the four products and the rounding bias do not overlap, so one row of full adders reduces the sum to two words. These words are added as a low and a high part, and the high part is formed for both values of the carry between them. The last stage selects the high part and tests the range. The reciprocal square root goes to every lane, so the factorization tail first copies it into a register per lane and component, in a stage of its own. The pivot test and the normalization share the tail's first stage, which keeps the tail at 11 cycles. For the same reason the MAC's output stage keeps four copies of r 2^k per lane beside the step's tag, one for each multiplier pair of the substitution tail (component and half of the sum).

An engine with fewer lanes would have to fill them better. A lane stands for one row, and a factorization step of column j uses only the U - j lanes on and below the diagonal, so at U = 16 about a third of the lane cycles of the factorization carry a term. Packing two short steps into one pass would need a second read of the L and M RAMs per cycle, a rotator on their words, a tag per lane instead of per step in the tails, and an arbiter that pairs steps whose lane counts fit together. At U of 8 or less half of the lanes of every core are idle, and two matrices could share a core on the two halves of its lanes. Neither has been designed further.

Small-matrix engine and demapper
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The small-matrix engine ``kt_sme_top`` holds two streams, equalization (``kt_sme``) and Neumann steps (``kt_sme_step``), and one product array for both. The array has four lanes (``kt_sme_dot``), each an exact 16-term complex dot product of 18-bit operands, so it performs 64 complex MACs per cycle. A lane registers its operands (four copies of a and one of b, so that every operand bit drives one partial product), splits each product at bit 9 of b and returns its sum four cycles later. With ``split`` set it returns terms 7:0 and 15:8 as two sums, so at U <= 8 every lane serves two dot products of eight terms. Sums are exact, so each stream applies the roundings of ``doc/arithmetic.rst`` to exactly the values that it specifies, whatever the split and the order of the terms.

The array takes one stream per cycle:

- An equalization issue reads the X and Y RAMs and holds the array in the next cycle, when the read data arrive.
- A step group is issued from the step engine's registers straight into the array, in any cycle that the equalization does not hold.
- A step group that is refused makes the equalization yield in the same cycle, so the step owns the following cycle. When both streams want the array they alternate, and each waits at most one cycle. ``kt_sme_top_chk`` asserts both bounds.

Products per cycle, at U <= 8 and above:

.. list-table::
   :header-rows: 1

   * - Work
     - U <= 8
     - U > 8
   * - Equalization, one issue
     - layers 4g to 4g+3 of symbols s and s+1 (two beats)
     - layers 4g to 4g+3 of symbol s (one beat)
   * - Step, one group
     - eight entries of T or of the upper triangle of P
     - four entries
   * - Array cycles per subcarrier, equalization
     - 6 ceil(U/4)
     - 12 ceil(U/4)
   * - Array cycles per step, adaptive mode
     - ceil(U^2/8) + ceil(U(U+1)/16)
     - ceil(U^2/4) + ceil(U(U+1)/8)

The demapper takes one beat per cycle, so the equalization of a subcarrier takes 12 ceil(U/4) cycles on its output, and at U <= 8 it leaves the array free in half of them.

Equalization
^^^^^^^^^^^^

The equalization stream runs a free pipeline with credit-based input and an output buffer. The X RAM has four banks, bank k holding rows 4g + k of both subcarrier buffers, so one read gives the four rows of an issue. The Y rows of even and odd symbols sit in two RAMs addressed by buffer and symbol pair, so a packed issue reads symbols s and s+1 in one cycle. At U <= 8 the X row takes both halves of a lane's a operand and the two Y rows one half each of b. Each lane sum goes through its own rounding (``kt_sme_round``), and a beat reads mu, scale and shift seven cycles after its issue.

The output buffer has two sides of 16 beats. Side 0 takes every beat of an unpacked issue and the even symbol of a packed one, side 1 the odd symbol. The link reads side 0 until a beat that ends a symbol of a packed issue and then the same groups from side 1, so beats leave in subcarrier, symbol and group order. An issue needs a credit on each side it writes, so the lanes never stall, and they run ahead of the demapper while the step stream takes the other cycles. The per-layer gain takes the operands of each X row from a register, not from the scheduler's FIFO output. It writes rho and the symbol shift one cycle ahead of mu, scale and LLR shift, and that earlier write releases the buffer for its first beat, so U = 1 still takes 13 cycles per subcarrier. The gain keeps its own multipliers and does not use the array.

The array has no cycles to spare for the gain's products at the rates of the table above. On the array a layer would take at least three lane results (t_i X_ii and the two halves of g W_m s, with W_m s formed once per job), issued in two rounds with the reciprocal between them. An issue returns 16 such results, so a subcarrier would need at least 3U/16 more issues. Only at U <= 8 does the equalization alone leave the array idle, in half of its cycles. Above 8 layers it issues in every cycle in which the demapper takes a beat, as the 36 and 48 cycles per subcarrier that ``make test-sme`` measures at U = 10, 13 and 16 show against the 12 ceil(U/4) issues, and at U = 12 and 16 every lane of every issue is busy as well. The gain would therefore add at least two cycles per subcarrier at U = 12 and three at U = 16. With both streams busy the step stream takes nearly every cycle that the equalization leaves, so at 16 layers the gain would slow adaptive mode as well. The reciprocal's Newton step stays in ``kt_recip`` for the same reason, and because two more rounds through the lanes would lengthen the gain latency, which the buffer release waits on.

The demapper is fully pipelined at one beat per cycle, and selects the nearest levels by comparisons against mu-scaled thresholds. Each of its three partial products per LLR is formed from two register copies of the distance, one per half of the weight, and the two halves are added in the same stage.

Steps
^^^^^

The step stream is a second inverse producer beside the Cholesky engine. It works in three overlapped stages:

- Intake (``kt_sme_step_load``) has two request slots. In adaptive mode the base rows land in a RAM and, once Lz is known, a pass of one row per cycle turns them into Z. In approximate mode ``kt_sme_step_init`` forms the weighted row norms, the reciprocals and alpha, and the pass writes the diagonal. The pass takes three stages per row: the reads of the base row and of the row of A' with the shift amounts, the shifts with the saturation, and the rounding increments with the writes. It writes the row of A' into compute's banks at the second stage and the row of conj(Z) at the third. Intake moves on to the other slot after the first stage of the last row and marks the slot full at the second. The last row of Z lands a cycle later, while compute may read the first group of the request, which reads rows of Z below U - 1 only. The initializer reads one row of A' per cycle from intake's RAM, as stored and without the conjugates below the diagonal, because it needs only the squares of the entries. It squares the row, sums the 16 terms of a row norm in carry-save form and resolves the sum in two half-width stages. F is accumulated in two halves with the carry between them registered. The bit counts and normalizations of S_i and F each take a stage of their own ahead of the reciprocal. The operands of each entry product are selected a stage ahead of it, and the product is split at bit 9 of the reciprocal into two halves, which are added in the next stage. For alpha^opt the factor U is applied to gF once per request, before the first entry.
- Compute (``kt_sme_step_seq`` and ``kt_sme_step_tail``) issues a group of entries into the array whenever it is granted: every entry of T, then the upper triangle of P for each Neumann term. A group holds eight entries at U <= 8, entry 2l and 2l+1 in the two halves of lane l, and four entries above. Rows are visited alternately forward and backward, so the columns of a group lie within four consecutive indices wherever it changes rows. Each group is planned from where the one before ends, and every entry is placed from that start by counting the rows that begin before it, so the plan is no chain from lane to lane. ``make test-sme_plan`` compares the plan from every start with one made lane by lane and walks every request of T and P through it. The group in the sequencer's registers reads its operands from the banks, and the data wait in the RAM outputs until the array takes the group, so a group is read in the cycle the one before it issues. A request of four layers or more reads its first group as it starts, because that group reads no row of Z that is still being written. An entry of P in row i is read once row i of R' is written, so the two phases overlap. Between terms the rounded P is copied into W, starting with the end of the term. The next request starts with the read of the last group of the one before, so the array sees no gap between requests. T is shifted with its rounding bit kept apart, so I - T is formed and saturated on 21 bits. The imaginary part of T is minus that of the sum, and R' takes the sum's imaginary part rounded half down, which equals minus the rounded imaginary part of T and needs no negation ahead of the shift. The Z term of P is shifted beside the last stage of the dot products, and P is added in two half-width stages, with the rounding bit of Z as the carry into the low half. The bit count of a group of P is that of the OR of its folded components. In the test every 16 x 16 partial product of the residual powers has operand registers of its own. The weighted norm (``kt_sme_step_norm``) sums the eight weighted terms of a group, all non-negative, so its saturating sum is the same in any grouping. The norm and the test (``kt_sme_step_test``) are fully pipelined.
- Output (``kt_sme_step_out``) reads one of two P buffers and rounds one full Hermitian row per cycle, so the rows of one request leave while the next one is computed. A row is rounded in two stages, the shift and the saturation first and an 18-bit increment second. The rounding bit of a conjugated entry enters the increment inverted, so the negation needs no carry of its own. The copy of P into W is rounded the same way. Responses leave in request order and the link has no back-pressure.

A request is computed only when one of the two P buffers is free, so its result always has room, and the scheduler sends a request only with room in its inverse store. The step checker asserts that compute starts only into a free buffer and that a finished result leaves row by row without a gap.

Step storage
^^^^^^^^^^^^

Every matrix of the step engine sits behind the RAM wrapper ``kt_ram_1r1w``. Compute reads a row of the left operand and a column of the right operand for each entry of a group. Z, W and A' are Hermitian, so a column is read as a row of the conjugate: Z and W are held as the rows of conj(Z) and conj(W), and the residual forms conj(Z_i) . A_j, whose conjugate is T_ij. This needs A' with a real diagonal and a base that is Hermitian entry for entry, which the checker asserts on the request link. Z_ij for P is entry i of column j, so it comes from the operand of the first term and from a read of conj(Z) in the later ones.

The operand matrices are held in eight banks of half rows (``kt_sme_step_bank``). Half h of row i sits in bank (i + 4h) mod 8, so four consecutive rows, or any rows below 8 with their low halves, take distinct banks. The rows of a group stay in such a window, and the bank checker asserts one row per bank and port in each cycle. R' and P arrive in groups of entries, so each of their rows is gathered in one of four line registers. A row of R' is written with its last entry, and a read of the same cycle takes it from the bank's write data. P keeps the upper triangle only and is read as full Hermitian rows, so it sits in 16 banks with entry (i, j) in bank (i + j) mod 16 at address i (``kt_sme_step_herm``). A row and the column that completes it then take every bank once. These banks take one row per cycle, so finished rows of P are written in order, and a line is reused four rows on, at the earliest in the cycle its row is written. The upper triangle of A' is held the same way, so that intake can form full rows of A' for the initializer and for compute.

.. list-table::
   :header-rows: 1

   * - Matrix
     - Layout
     - Bits
     - Written by
     - Read by
   * - Upper triangle of A'
     - 16 skewed banks of 36-bit entries
     - 9,216
     - request rows
     - initializer and pass, one full row per cycle
   * - Base rows
     - one RAM of 576-bit rows
     - 9,216
     - request rows, below the diagonal conjugated
     - pass, one row per cycle
   * - A', two slots
     - eight banks of half rows
     - 18,432
     - pass
     - residual, as columns
   * - conj(Z), two slots
     - eight banks of half rows
     - 18,432
     - pass
     - residual as rows, first term as columns, Z_ij of every term
   * - R'
     - eight banks of half rows, four line registers
     - 9,216
     - residual, one row at a time
     - terms, as rows
   * - conj(W)
     - eight banks of half rows
     - 9,216
     - copy of P
     - terms after the first, as columns
   * - P, two buffers
     - 16 skewed banks of 112-bit entries each, four line registers
     - 57,344
     - terms, one row at a time
     - copy into W and output, one full row per cycle

The wrapper keeps a RAM of up to ``FLOP_MAX_BITS`` bits (4,096 by default) as a flop array, so at that setting every bank above except the base rows is a flop array behind a single read and write port.

The banks hold 576 to 2,304 bits each, and the platform's smallest two-port macro is 32 x 46, so macros would take about 330 mostly empty instances. The banks save the row and column selects of a flop array but not its flops, and the engine keeps 194,962 registers (``make synth TOP=kt_sme_flat RTL_F=syn/kt_sme_flat.f``). The line registers of R' and P and the bypass of R' add about 11.8 kbit of flops. The engine holds two requests at a time and adds no further subcarriers in flight.

Rates
^^^^^

``make test-sme_step`` measures the engine with both streams busy, every input valid and every output ready, in groups of twelve subcarriers as the scheduler sends them: twelve equalized subcarriers per group, with eleven steps in adaptive mode (S = 12, every step passing) and twelve in approximate mode.

.. list-table::
   :header-rows: 1

   * - Mode
     - (64, 8), cycles per subcarrier
     - (64, 16), cycles per subcarrier
   * - exact
     - 24.0
     - 48.0
   * - adaptive, S = 12
     - 24.5
     - 129.1
   * - approximate, K = 1
     - 63.0
     - 134.9
   * - approximate, K = 2
     - 62.9
     - 179.6
   * - approximate, K = 3
     - 66.1
     - 229.8

At (64, 8) adaptive mode keeps pace with the Gram array's 33 cycles per subcarrier, and the test fails above that. The step stream alone takes 27.0 cycles per request at (64, 8) in adaptive mode, where intake is the limit, 97.6 at (64, 16) and 63.7 at (64, 8) in approximate mode with K = 3. A lone request takes 70, 178 and 147 cycles from its first row to its last response row. In approximate mode the initializer and the two request slots, not the array, set the rate.

At (64, 16) the array cannot keep pace with the Gram array's 82 cycles per subcarrier in adaptive mode. A subcarrier takes 12 U^2 = 3,072 complex MACs for its equalization, and a step takes U^3 = 4,096 for T and U^2 (U + 1) / 2 = 2,176 for the upper triangle of P, 6,272 in all. At S = 12 eleven of every twelve subcarriers are stepped, so a subcarrier needs about 8,820 complex MACs on average, which is 137.8 cycles of the 64 lanes with every lane busy. Keeping pace with the Gram array would take about 108 complex MACs. On the full job (64 antennas, 16 layers, 136 RBs) ``make perf`` measures 230,801 cycles, 141.4 per subcarrier. The 129.1 cycles of ``make test-sme_step`` lie below this count. The test measures over five groups only, and steps that run ahead of the equalization there would explain the difference, but that has not been checked.

Packer
~~~~~~

Two gather banks of four lane RAMs (2,304 x 64 bits each, 72 KB per bank) hold one layer-RE per word, with layer l of subcarrier k in lane RAM (k + l) mod 4. A bank gathers G = floor(64 / U) RBs, independent of modulation, so a bank holds 36 G U words per lane and at most 2,304. When G + 1 to 2 G - 1 RBs of a job are left, they are split into two groups that differ by at most one RB, the larger first. The drain reads a run at four subcarriers per cycle, so a full group takes 12 U (3 G + 1) cycles, and a short last group would leave most of that behind the job's last beat. Each (layer, symbol) run of a gather is one write request with exact strobes, and each 64-byte line of the fault map is one request. Only the oldest unfinished job issues requests, so every completion belongs to it.

A lane RAM of 2,304 words would tile as 18 rows of ``fakeram7_128x64`` behind a 5-bit row select, which could address rows that do not exist. Each lane RAM is therefore built as one RAM of 2,048 words and one of 256 words (``kt_pack_bank``), and bit 11 of the word address picks the RAM. At the slow corner the RAM wrapper tiles the lower RAM as one row of two ``fakeram7_2048x39`` and the upper RAM as two rows of ``fakeram7_128x64``. The upper RAM ignores bits 10:8, so an address of 2,304 or more would alias, and the checker asserts that none is used. The one-bit row register of a one-row tiling in ``kt_ram_sp`` can hold 1 only from power-up, and it then selects a padded row that reads zero. Each lane RAM takes 9,362 µm² with the macro halos, and the eight take 74,900 µm², where the 1,152-word lanes of G = floor(32 / U) took 72 macros of 128 x 64 bits and 38,190 µm².

The write port holds each burst about 213 cycles from its address to its response in the memory of target 1, and it keeps 16 bursts outstanding, so it finishes a burst about every 13.3 cycles. At 16 layers a gather of four RBs sends 192 runs of 48 subcarriers, and a 256QAM run is six lines. The table gives the bursts of an exact job at 64 antennas, 16 layers and 136 RBs, every layer 256QAM, and the cycles of the write port at 13.3 cycles per burst. A run that crosses a 4 KB boundary is split by the write manager, and the split count assumes run starts spread evenly over the 64-byte lines of a 4 KB page.

.. list-table::
   :header-rows: 1

   * - Gather
     - LLR runs
     - 4 KB splits
     - Fault lines and status
     - Bursts
     - Write port cycles
   * - G = 2 (1,152-word lanes)
     - 13,056
     - about 410
     - 103
     - about 13,570
     - about 180,500
   * - G = 4 (2,304-word lanes)
     - 6,528
     - about 510
     - 103
     - about 7,140
     - about 95,000

The Gram array needs 82 cycles per subcarrier at (64, 16), about 133,800 cycles for the 1,632 subcarriers, so with G = 4 the write port is no longer the bound of this job. The drain reads 3 G + 1 slots per run, 13 cycles at G = 4, which is close to the write port's pace but below the Gram array's.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Result
     - Target
     - Make target
   * - Two exact jobs back to back at (64, 16), 136 RBs, every layer 256QAM, memory of target 1
     - 136,308 cycles per slot (138,940 and 133,676 cycles), 14,486 write bursts, 16 bursts outstanding on 45% of cycles
     - 160,000 cycles per slot
     - ``make perf``
   * - Exact job at (64, 16), 136 RBs, modulation drawn per layer
     - 138,636 cycles, 6,947 write bursts, 16 bursts outstanding on 41% of cycles
     -
     - ``make perf``
   * - Exact job at (64, 8), 273 RBs, alone and two back to back
     - 120,919 cycles, and 119,371 cycles per slot
     -
     - ``make perf``

The descriptor check refuses a layer count outside 1 to 16, but the packer's own ports can still carry one, and the packer then gathers min(U, 16) layers. A context of 17 to 31 layers still sends ceil(U / 4) beats per subcarrier and symbol. The fill side takes them all, drops the lanes of layers 16 and up and hands on groups of 16 layers, and the status record gives the SINR sums of layers 0 to 15. A context of 0 layers has no LLR beats and no group, and its fault map and status record are written as for any other job, with no SINR sums. Every group therefore holds 1 to 16 layers and fits the 2,304 words of a lane RAM.

The packer has five sources of writes, and the oldest job's requests are taken from them in this order of priority: the status record, a fault map line, a precoder burst, a burst of transform-pass LLRs and a gather run. A request is issued only when its data is queued or, for a gather run, when the run's bank reads can start, so no request waits on a later one. An order queue of four entries remembers the source of each request and steers the write data.

- Scratch rows. On a retirement beat the demapper puts x~ of a DFT-s-OFDM lane into bytes 3:0 of the lane, I low and Q high, and zero where the RE is erased. The gather stores it like any layer-RE, and the drain writes such a layer as if it were 16QAM, at ``S + 576 N l`` instead of the layer's LLR buffer, with kind ``KT_WR_SCRATCH``. S has bits 5:0 of ``SCRATCH_ADDR`` cleared, so every scratch row starts on an 8-byte granule.
- Fence. Once the fill side has taken the job's last retirement beat, no group of the job is left in the drain and every scratch write has its completion, the packer pulses ``fence_valid`` with the job's tag. Only the oldest job writes, so a job is fenced after the status of every earlier job, and one register per layer is enough to hold the ``rho_bar`` values that the pass sends next.
- Transform-pass LLRs. Transform beats pass by the gather into ``kt_pack_pass``. The pass runs layers and symbols in order, so the LLR buffer of a DFT-s-OFDM layer arrives as one stream of 144 N Qm bytes from ``LLR_ADDR + l LLR_STRIDE``. Each beat adds Qm / 2 granules to the current line, and a layer ends on a full line or on a line of four granules. The layer offset l ``LLR_STRIDE`` is formed as four shifted terms in a stage of its own.
- Precoder lines. The N blocks of a job lie back to back from P, so line n of RB r always follows the line before it, and line 0 of RB 0 restarts the address at P. A block is counted when its last line is written.

Transform-pass LLRs and precoder lines each go through a ``kt_pack_lines`` queue, which issues a burst of consecutive lines once all of them are queued. The transform pass uses a queue of eight lines and bursts of up to four. The precoder uses a queue of 16 lines and bursts of 16, because a block at (64, 8) has 33 lines, and in bursts of four the blocks of a full carrier take more bursts than the write port issues beside the LLR runs. Lines of a job that is aborted are dropped at the head of the queue, except those of a burst already requested, which are still sent.

The status record of a job is requested when all of the following hold:

- every request of the job has its completion, and no beat, group, fault line or queued line of the job is left in the packer
- for a job with the precoder export, N blocks have been written
- for a job with DFT-s-OFDM layers, the pass's last beat has been packed and the SINR sums of those layers are formed
- for an aborted job, ``pipe_busy`` of its tag is low

The SINR sum of a DFT-s-OFDM layer first counts the subcarriers where the layer is not erased. After the pass has ended, one multiplier replaces each count by count x ``rho_bar``, one layer per cycle. The operands and the product are registered, so the products take 19 cycles per job.

We write the fault map of a job with DFT-s-OFDM layers as it arrives and do not hold it until the pass ends. Holding it would stop the stat link, which would stall the small-matrix engine before the job's last retirement beat, and the fence waits for that beat. Precoder lines and LLR beats are taken into separate queues, so lines of the next job never block the current job's LLRs, and the other way round.

``HasIdft = 0`` removes the raw lanes of the demapper, ``kt_pack_pass``, the ``rho_bar`` registers and the products, and ``HasPrecoder = 0`` removes the precoder queue. The checker ``kt_pack_chk`` asserts that scratch, LLR and precoder requests stay inside their job's buffers and write each byte once, that the fence follows every scratch completion of its job, that the transform beats follow the beat format, that every group holds 1 to 16 layers, and that the status follows the pass's last beat and every precoder block. ``kt_pack_lines_chk`` asserts for both line queues that every data beat belongs to the oldest burst taken and that only the burst's last beat closes it.

Transform-precoding IDFT
~~~~~~~~~~~~~~~~~~~~~~~~

``kt_idft`` takes the M = 12 N_RB equalized symbols of one (layer, symbol) row, frequency first, and returns the unitary IDFT in time order, computed as ``doc/arithmetic.rst`` specifies. It runs inside ``kt_dfts_pass``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and synchronous active-low reset
   * - ``in`` (``kt_idft_if.dst``)
     - in
     - one point per handshake: ``re``, ``im`` (16-bit symbol scale), ``rb_count`` (N_RB), ``tag`` and ``last``
   * - ``out`` (``kt_idft_if.src``)
     - out
     - the transform's points in time order with the same fields, ``last`` on point M-1
   * - ``busy``
     - out
     - high while any point of a transform is inside the unit

The source must keep ``rb_count`` and ``tag`` stable over a transform, use only the 53 supported values of N_RB, and raise ``last`` on exactly the M-th point. The checker asserts all three, and the unit does not recover from a broken contract. ``in.ready`` is low while ``rst_n`` is low.

The unit is a chain of an input register, four stages and an output buffer:

- The input register numbers the points and looks up the length-table index of N_RB.
- Each stage writes arriving points into one bank of a ping-pong pair (3,240 words of 43 bits each) at the address that travels with the point. Once a bank holds a whole transform, the stage reads it in butterfly order, applies the block-floating-point shift and the twiddle, and runs a serial r-point DFT. Each lane keeps the sum for one output, and the r results then leave one per cycle with their address in the next buffer. A stage has as many lanes as its largest radix, ten in the first three stages and six in the last.
- The twiddle comes from a phase accumulator, a coarse quarter-wave table and a fine table, and one complex product. The real part of every fine factor is 2^19 less at most 10 and its imaginary part is below 2^12, so that product takes a shift, two 21 x 5 products and two 21 x 13 multipliers. ``rtl/idft/gen_idft_tables.py`` checks both limits when it writes the table.
- The output buffer reads each transform in natural order and applies the normalization, rounding and saturation.

Points travel between stages with 23-bit I and Q. A buffer word holds 21-bit I and Q and one bit for the scale. At 43 bits the word no longer fits the 2,048 x 39 macro, and the RAM wrapper tiles each bank in the least area with 26 macros of 128 x 64 bits (four of 2,048 x 39 would take 20% more). The stage rounds each butterfly result at both scales of ``doc/arithmetic.rst`` in one pipeline step and keeps the fine one in the next step when both of its parts fit 21 bits. The bank wrapper ``kt_idft_banks`` packs a value whose I or Q does not fit 21 bits as I and Q shifted down by 2 with the bit set, and unpacks it on the read side, so the packing itself loses nothing. The checkers assert that every value written to a bank fits 21 bits or is a multiple of 4.

Every read reserves an entry in the stage's output FIFO (32 entries, and 8 in the output buffer), so backpressure never drops a point. The output buffer registers the bank output before the normalization products, because the row select of the RAM tiling, the word unpacking and the bank select together left no time for the multiplier. A bank is read in the cycle after its last write and written again in the cycle after its last read. Transforms of one length therefore stream at one point per cycle without gaps.

Each root component of a lane is split into high 2^11 + low, with the low part signed in [-2^10, 2^10), and the two partial products are summed in the next pipeline step. The twiddle product is split in the same way at bit 11 of the twiddle, with the low part unsigned, and its partial products are summed and rounded in a step of their own. To keep fanout low, each lane keeps its own copy of the twiddled input, and the products of its real and imaginary parts read separate copies of the root, so every root bit feeds one product. The twiddle product likewise reads two copies of the point and of the twiddle, and the normalization products of the output buffer read two copies of the bank select and of the norm. These copies carry the ``keep`` attribute, because synthesis merges equal registers otherwise. A lane accumulator is cleared by the input that closes a butterfly and by reset, so the first input of the next butterfly needs no select in front of the adder, and the checker asserts that every butterfly starts from zero.

A length change costs stalls only when the next transform is shorter. The shorter transform then waits at each stage until the longer one has been read out of the bank it needs. When a stage's radix drops between two transforms, its reader also waits up to r_old - r_new cycles before it starts the new transform, so that the serial butterfly does not overwrite results that have not left yet.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Result
     - Target
     - Make target
   * - Sustained rate, four transforms of 3,240 points back to back
     - 12,960 points in 12,960 cycles, at the input and at the output
     - one point per cycle
     - ``make test-idft``
   * - Latency from first input to first output, 3,240 points
     - 16,295 cycles
     -
     - ``make test-idft``
   * - Stall cycles of seven length changes (3,240 to 12 and back, among others)
     - 9,624 in all
     - each change at most the pipeline fill (16,295)
     - ``make test-idft``
   * - Outputs against the bit-true model, 97 transforms (53 lengths, random mix, stalls, reset)
     - no mismatch
     - bit-exact
     - ``make test-idft``
   * - Outputs against the C++ model, the 97 transforms above and 228 concentrated, saturating or gathered transforms
     - no mismatch
     - bit-exact
     - ``make test-idft``
   * - Error against ``numpy.fft``, 96 transforms
     - largest 0.53 of the RMS limit and 0.18 of the peak limit
     - the bound in ``doc/arithmetic.rst``
     - ``make test-idft``

Synthesis at the slow ASAP7 corner puts the buffers in RAM macros. The netlist is timed with ideal clocks and wires and without the buffers that layout adds. Hold is not timed at this step. The layout of the whole unit is in section "Layout of the units".

The whole unit (``make synth TOP=kt_idft RTL_F=rtl/idft/kt_idft_unit.f``) has not been synthesized with 23-bit values. With 21-bit values it met the clock with +27.4 ps in 255,717 cells. We synthesized each stage and the output buffer on their own instead. A unit synthesized alone sees its inputs as chip ports, with a budget of 625 ps and one unbuffered net behind each, so the paths from its inputs to the bank writes and to the headroom are not meaningful there and are left out below. Every path in the table starts at a register or at a RAM macro of the unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup slack from a register
     - Worst setup slack from a RAM read
     - Synthesis estimate
     - Cells
     - Make target
   * - Stage 0
     - +100.9 ps, lane accumulator into hold
     - +2,026 ps
     - met, 70 ps to spare
     - 80,246
     - ``make synth TOP=kt_idft_stage RTL_F=rtl/idft/kt_idft_stage_unit.f PARAMS=STAGE=0``, then ``make synth-paths TOP=kt_idft_stage``
   * - Stage 1
     - +154.2 ps, lane partial product
     - +2,027 ps
     - met, 14 ps to spare
     - 80,654
     - ``make synth TOP=kt_idft_stage RTL_F=rtl/idft/kt_idft_stage_unit.f PARAMS=STAGE=1``, then ``make synth-paths TOP=kt_idft_stage``
   * - Stage 2
     - +158.8 ps, lane partial product
     - +2,032 ps
     - met, 44 ps to spare
     - 80,721
     - ``make synth TOP=kt_idft_stage RTL_F=rtl/idft/kt_idft_stage_unit.f PARAMS=STAGE=2``, then ``make synth-paths TOP=kt_idft_stage``
   * - Stage 3
     - +153.1 ps, lane accumulator
     - +1,974 ps
     - met, 47 ps to spare
     - 57,153
     - ``make synth TOP=kt_idft_stage RTL_F=rtl/idft/kt_idft_stage_unit.f PARAMS=STAGE=3``, then ``make synth-paths TOP=kt_idft_stage``
   * - Output buffer
     - +68.3 ps, normalization product
     - +2,409 ps
     - met, 250 ps to spare
     - 5,563
     - ``make synth TOP=kt_idft_out RTL_F=rtl/idft/kt_idft_out_unit.f``, then ``make synth-paths TOP=kt_idft_out``

The two slack columns come from ``synth-paths``, because the worst slack in the summary of a unit alone is that of its input ports. The synthesis estimate is the one of ``synth`` and includes those ports. The equivalence check of the whole unit's netlist against the RTL has not been run with 23-bit values. With 21-bit values it ended inconclusive after 41 minutes (``EQ_UNIT=kt_idft EQ_F=rtl/idft/kt_idft_unit.f EQ_RESET='rst_n: 0'`` on the equivalence target of ``tools/tools.mk``). Each stage, the output buffer and the frame buffers, synthesized alone, are proved equal to their RTL with the full claim, in 5 to 100 s each with its synthesis (``make equiv EQ_UNIT=kt_idft_stage EQ_F=syn/kt_idft_flat.f EQ_PARAMS=STAGE=n``, and ``EQ_UNIT=kt_idft_out`` and ``EQ_UNIT=kt_idft_banks`` with the same list).

The test draws its inputs and bit-true expected outputs with ``dv/unit/idft/idft_cases.py`` into the build folder at test time. The bit-true model ``dv/unit/idft/idft_model.py`` is written from ``doc/arithmetic.rst``. Each of the 53 lengths runs once with Gaussian, noisy 16QAM, full-scale random, constant, impulse or zero input, followed by random lengths with 30% of the input and output cycles stalled.

The IDFT of the C++ model in ``dv/model`` is written separately from the same text. Through ``dv/unit/idft/idft_compare.cpp`` the test requires it to match the Python model on every drawn transform and the design on every output of both builds. The same program writes cases of its own, with expected outputs from the C++ model, in which every length gathers into one output, once below saturation (a single point at 30,000) and twice far above it (full-scale corners in phase, and a full-scale constant). Every length also takes one input that gathers its energy into the partial sums of stage 1, 2 or 3 (a full-scale tone on one butterfly group, low noise elsewhere), and M = 3,072 and 2,700 take one more at stage 3. A third simulation runs them.

The IDFT has 178 multiplier groups, 48 in each of the first three stages and 32 in the last, and its largest partial products are 24 x 11 bits (low part of a lane product) and 23 x 12 bits (low part of the twiddle product). A transform whose radix at a stage is smaller than the stage's lane count leaves the other lanes idle. With 26 macros per bank the IDFT holds 260 RAM macros and a 26-to-1 read select per bank, where a 43-bit macro of 2,048 or 4,096 words would take two or one per bank. The register copies with the ``keep`` attribute cost about 3,100 registers and 2% of the unit's area. A twiddle is held to 3.5 LSB of Q1.19 (2^-17), because the 20-bit table index alone leaves up to 1.6 LSB at that scale.

Beyond ``make test-idft``, the IDFT of the C++ model is held against a direct double-precision transform on seven kinds of input at every length (``make test-model_selftest``), on 424 saturating transforms (``make test-model_idft_saturation``) and on 636 gathered transforms (``make test-model_idft_gathered``).

A smaller IDFT
^^^^^^^^^^^^^^

A smaller unit would run the stages one after another, in place, on one frame buffer while the other buffer drains the previous transform and fills with the next one. It would take:

- Two buffers of 3,240 x 43 bits, 279 kbit. The architecture's 210 kbit assumes 16-bit I and Q, which the 43-bit buffer words of ``doc/arithmetic.rst`` do not allow.
- Four points per cycle in each pass, because the up to four passes of a transform must end within the 3,240 cycles of one fill. Each buffer then needs banks that serve four reads and four writes per cycle, for example eight single-port banks with an address map free of conflicts for every radix from 2 to 10, and the engine needs four serial butterflies and four twiddle generators (about today's multipliers).
- A fill that writes each input point at the address that the drain has just read. The drain reads in output order, so the buffer order is permuted anew for every transform, and a change of length must restart that chain of permutations without a gap. A third buffer (379 kbit in all) avoids the chain, because fill and drain then use separate buffers.
- Block-floating-point headroom gathered per pass instead of per stage buffer, and checkers rewritten for one shared engine.

Transform pass
~~~~~~~~~~~~~~

``kt_dfts_pass`` turns the scratch rows of a job's DFT-s-OFDM layers into transform beats for the demapper. It listens to the SME link while the job retires, waits for the packer's fence, and then reads, transforms and sends one (layer, symbol) row after another. A job has DFT-s-OFDM layers when ``ctx.dfts`` has a bit set below U. The unit is built when ``KT_HAS_IDFT`` is set, together with ``kt_dfts_mux`` and the sample-port arbiter.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and synchronous active-low reset
   * - ``ctx`` (``kt_ctx_if.user``)
     - in
     - context table and abort flags
   * - ``tap`` (``kt_re_if.mon``)
     - in
     - the SME's beats, taken on ``valid`` and ``ready``
   * - ``llr_tap`` (``kt_llr_if.mon``)
     - in
     - the demapper's beats, for the pass's last LLR
   * - ``link`` (``kt_dfts_if.pass``)
     - in, out
     - fence from the packer, averaged SINR to the packer
   * - ``rd`` (``kt_rd_if.client``)
     - out, in
     - scratch reads with route ``KT_DST_SCRATCH``, and their responses
   * - ``out`` (``kt_re_if.src``)
     - out
     - transform beats towards ``kt_dfts_mux``
   * - ``hold`` (``kt_hold_if.pass``)
     - out
     - done pulse to the scheduler
   * - ``busy_tag``
     - out
     - one bit per tag while the pass holds anything of that job

The pass works in four parts:

- The collector registers every SME beat of a job with DFT-s-OFDM layers. It adds mu16 of symbol 0 into one 28-bit sum per layer and ORs each lane's erase flag into a 16 x 12 map of (layer, symbol). The scheduler hold keeps other jobs off the link until the pass is done, so one set of sums serves.
- On the fence, the averaged gain of each DFT-s-OFDM layer is formed, one layer per cycle. The sum plus 6 N is multiplied by the length's reciprocal constant from ``kt_dfts_tables_pkg`` (written by ``rtl/idft/gen_dfts_tables.py``, which also checks that every quotient is exact), and an instance of the SME's ``kt_sme_gain`` turns nu_bar into mu_bar16, cm, csh and rho_bar. Each layer's rho_bar leaves as one SINR pulse about 20 cycles after the fence.
- ``kt_dfts_read`` walks the rows (layers ascending, symbols ascending) and requests up to 16 beats at a time into a read buffer of 32 beats of 128 bytes. A request reserves its slots when it is issued, and its route's beat field names the first slot, so responses land in any order without a ready. A row may start at any 16-byte offset of a beat, so the reader takes one 32-bit point per cycle out of the beat that holds it. A slot is freed as soon as its last point has been read.
- Four IDFT outputs make one transform beat. The beat takes mu_bar16, cm and csh of its layer and the erase flag of its (layer, symbol), and waits until every SINR pulse of the job has left.

The pass is done when its last beat (``job_last`` with ``transform`` set) passes the demapper's output. The scheduler then starts subcarriers of other jobs again. It stops doing so once it has started a subcarrier of a job with DFT-s-OFDM layers, and it waits for the done pulse or the job's abort.

When the job is aborted during its pass, no further read is issued and the row that has started into the IDFT is finished with whatever the buffer holds, because the IDFT needs every point of a row. Rows and beats of the aborted job are then dropped at the output, and ``busy_tag`` stays high until none of them is left, so the job's status and the reuse of its tag wait for the drain.

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
   * - read buffer (``kt_ram_1r1w``)
     - 32 x 1,024 bits, 32 kbit
   * - rows requested and not yet read
     - 32 rows, flops
   * - rows inside the IDFT
     - 16 rows, flops
   * - collector sums and erase map
     - 16 x 28 and 16 x 12 bits, flops
   * - per-layer mu_bar16, cm and csh
     - 16 x 41 bits, flops

A row streams into the IDFT at one point per cycle, and a change of row costs one cycle. The buffer holds 1,024 points, which covers 200 cycles of read latency with room for the tile reads that wait behind the pass on the sample port. ``make test-dfts_pass`` measures 1.000 points per cycle at N = 270 with the memory ready on 90% of cycles, and 0.87 at N = 1, where a row has 12 points.

The unit test drives the pass alone. It feeds retirement beats, answers reads from a scratch image in random order after 20 to 200 cycles, and checks every IDFT input point against the image, every SINR pulse and every beat's mu_bar16, cm, csh and erase flag against a reference written from ``doc/arithmetic.rst``, and the beats' time points against the IDFT's outputs. Two of its jobs are aborted, one while rows are read and one after beats have left.

``kt_dfts_mux`` serves a waiting transform beat ahead of an SME beat, unless the SME beat is already on the output and not yet taken. An offered beat keeps the grant until the demapper takes it, so the output never changes under a withheld ready. Its checker ``kt_dfts_mux_chk`` asserts that both sources hold their beats, that each taken beat reaches the output unchanged from the source that was granted, and the priority rule, which tells the sources apart by the ``transform`` bit. ``make test-dfts_mux`` drives both inputs at random rates against random output stalls and compares every output beat with the beats each source showed. It also resets the mux while an SME beat is held ahead of a waiting transform beat, and then requires the transform beat to go first.

Precoder export
~~~~~~~~~~~~~~~

``kt_precoder`` forms the weights of ``doc/arithmetic.rst`` ("Precoder export") for subcarrier 6 of every RB and emits the RB's block as it lies in memory, one 64-byte line per beat. The packer writes line n of RB r at ``PRECODER_ADDR + r (64 + 4 B U) + 64 n``. Two taps feed it at the top level, and ``KT_HAS_PRECODER = 0`` removes the taps and the unit, so the two links run straight through and the packer's precoder port is tied off.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and synchronous active-low reset
   * - ``chan`` (``kt_sc_if.dst``)
     - in
     - H' of the RB's subcarrier 6 as the Gram array receives it, B/2 beats of two antennas each, pairs in order. Only the tag and subcarrier of ``flags`` are read
   * - ``inv`` (``kt_mat_if.dst``, ``kt_eq_info_t``)
     - in
     - the U full rows of X of the same subcarrier in row order, with xe, e_i, eH, the zero-column mask and the loaded, failed and clipped flags
   * - ``out`` (``kt_prec_if.src``)
     - out
     - the block's lines: line 0 is the header, lines 1 to B U / 16 hold 16 weights each
   * - ``drop_tag``
     - in
     - one bit per tag, the job is aborted (``abort`` of the context table)
   * - ``busy_tag``
     - out
     - one bit per tag, high while any beat, row or line of that job is inside the unit

Both links must deliver the RBs in the same order, because the unit pairs them by arrival. The checker asserts that the two halves of every RB carry the same tag and subcarrier, that the subcarrier is 12 r + 6, and that rows and pairs arrive in order. ``chan.ready`` and ``inv.ready`` are low while ``rst_n`` is low.

Two taps at the top level feed the unit and keep this order:

- ``kt_prec_chan_tap`` sits on the link from ingress to the Gram array. For a job with the export bit it copies every beat of subcarrier 12 r + 6 into a buffer of 256 beats (eight RBs at 64 antennas, a ``kt_fifo`` of 1,044-bit words on a two-port RAM) through one register stage, and the Gram array takes the beat as before. The link moves on only when both have taken a copied beat, and a side that has taken it lowers its own valid, so neither side sees a beat withdrawn. The link stalls only while the buffer is full.
- ``kt_prec_inv_tap`` sits on the link from the scheduler to the small-matrix engine in the same way. It passes the U rows of X of the same subcarriers with ``last`` on row U-1 and leaves out the Y rows. It decides when row 0 is first offered (export bit, subcarrier 12 r + 6, job not aborted) and keeps that decision until the last row is taken, so an abort neither withdraws an offered row nor leaves the unit with part of an inverse.
- When row 0 of an inverse is first offered to the unit, its tag and subcarrier enter a four-place key queue in the channel tap. The channel at the head of the buffer is sent only when its own key is at the front of the queue, and the key leaves with the channel's last beat. A head channel is dropped when another key is at the front, because inverses arrive in channel order and its own can no longer come, or when its job is aborted and the queue is empty.

A channel waits in the buffer from its tap until row 0 of its inverse reaches the unit. In that time the window (64 slots at up to 8 layers) and the Gram array's banks hold about 70 subcarriers at most, so no more than seven RBs, its own included, have their channels in the buffer, and eight RBs at 64 antennas leave one to spare. At 16 layers the window holds 32 slots and fewer RBs wait. A full buffer only holds the link until an inverse arrives, because every buffered channel's subcarrier is already past the tap.

The key queue is needed because a job aborted between the two taps leaves channels without an inverse, and the unit would pair the next job's inverse with such a channel. The abort bit stays set while the channel tap holds a channel of the job, because the tap's busy bit keeps the context. An inverse offered in the cycle before its job is aborted has its key queued by the time the channel tap looks at the abort, so its channel is sent and not dropped, and the unit later drops the RB's lines by tag. The busy bits of the channel tap and of the unit go into ``pipe_busy``, and ``drop_tag`` is the abort bit of the context table.

The unit test ``make test-prec_tap`` drives the channel tap alone. Its ingress side sends jobs of 16, 32 and 64 antennas with and without the export bit. Its inverse side offers the key of every wanted channel once the channel has crossed the link, unless the job is aborted by then, with at most four keys waiting. Its precoder side stalls for up to 6,000 cycles. The test checks that every beat reaches the Gram side unchanged and in order, that the precoder side gets the wanted channels whose keys were offered, whole, in link order and each behind its own key, and that no channel of a job is copied once its abort is seen. One job is aborted while its first RB waits at the stalled precoder side and the next job's key is offered behind it, another while a wanted channel is half across the link, and one job fills the buffer until the tap holds the link. A reset falls while the buffer holds channels, and a beat follows in the first cycle after it.

The unit has two RB slots, each with its own single-port RAMs: a channel RAM of 32 words of 1,024 bits (one antenna pair, all layers) and an inverse RAM of 16 rows of 576 bits. The links fill one slot while the other is computed, each link with its own slot pointer, and a slot is freed once the last line of its block has entered the output FIFO. Beats are registered before they are written, so no port drives a RAM pin.

- While the rows of X arrive, a three-stage pipeline takes the bound g_i of each row's layer from the diagonal entry and keeps the running maximum. Three cycles after the last row the slot holds EW, the 16 rounding shifts and the RB index.
- The sequencer runs one group per antenna pair: U steps, one per layer j of the sum. Each step reads the pair's channel word and row j of X one cycle later, from registers, so the channel RAM's pins are driven straight from flops.
- The channel values of layer j are brought to the layer scale (hn) and multiplied in 32 complex MAC lanes, one per antenna of the pair and output layer i. Every real product is formed by two 18 x 10 multipliers in their own stage, with X split at bit 9, because hn drives all 32 lanes. The combine stage joins the parts in two adder levels, and the 40-bit accumulator follows.
- At the end of a group the 2U sums are copied to a result register and leave one pair of weights per cycle, in block order. Four stages round, shift, saturate and conjugate them, and a line builder packs eight pairs per line.

A group starts only when the 8-line output FIFO has room for every line it will complete, so nothing behind the sequencer stalls. The lines of an aborted job are not pushed into the FIFO, and their credits return at once. The job's RBs are still computed, at the normal rate, and lines already in the FIFO still leave, so that a presented line is never withdrawn. The serializer needs U cycles per group, so after an RB with more layers the first group of the next RB waits until the previous one has been read out.

The block costs (B/2) U cycles of the lanes. At (64, 16) that is 512 cycles for 16,384 complex MACs, which 16 lanes could not finish within the Gram array's 984 cycles per RB, so the unit has 32. At eight layers or fewer half the lanes are idle.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Result
     - Target
     - Make target
   * - Channel tap buffer over every job of ``make perf``, the adaptive slot of target 1 with the export included
     - peak 192 of 256 beats, ingress link never held by the tap
     - no hold
     - ``make perf``
   * - Channel tap buffer with the write port stopped for 300 to 3,000 cycles at a time, and for 12,000 cycles around an abort
     - peak 192 and 200 of 256 beats, ingress link never held by the tap
     - no hold
     - ``make test-top_precoder_backpressure``, ``make test-top_precoder_abort``
   * - Cycles per RB, ten RBs back to back at (64, 8)
     - 256
     - 396 (Gram array)
     - ``make test-precoder``
   * - Cycles per RB, ten RBs back to back at (64, 16)
     - 512
     - 984 (Gram array)
     - ``make test-precoder``
   * - Blocks against the Python model and the C++ model, 126 blocks (directed kinds, random sizes with stalls, arbitrary inputs, inverses from the Cholesky engine, and the RBs after an aborted job and after a reset)
     - no mismatch, on flop RAMs and on the RAM macro models
     - bit-exact
     - ``make test-precoder``
   * - Error against the double-precision ``conj(H A^-1)``, 74 blocks within the bound's range
     - largest 0.33 of the bound
     - the bound in ``doc/arithmetic.rst``
     - ``make test-precoder``
   * - The same error with inverses from the Cholesky engine of the C++ model, 9 blocks within the bound's range
     - largest 0.30 of the bound for correctly rounded inverses
     - none stated
     - ``make test-precoder``

Synthesis of the unit on its own behind its flat-port wrapper at the slow ASAP7 corner (``make synth TOP=precoder_lint_top RTL_F=dv/unit/precoder/precoder_unit_top.f``) gives 149,568 cells, 20,178 of them registers, and 31,351 um^2, with the slot RAMs in 154 RAM macros and the output FIFO in 12 register files. The netlist before placement meets the 3,125 ps clock with 61.5 ps to spare, on a path of the output rounding. The synthesis tool's estimate with wires, clock tree and buffers meets it with 10 ps to spare. Its layout is in section "Layout of the units". The elaboration check of the unit alone (``make elab-precoder ELAB_F_precoder=dv/unit/precoder/precoder_unit_top.f TOP=precoder_lint_top``) passes without a warning.

The slot RAMs are 32 and 16 words deep, so they fill only part of each 64-word macro (154 macros, 8,691 um^2). The unit reads the lower triangle of X from the full rows that the link delivers. This equals the specification's ``conj(X_ij)`` for every value of the symmetric 18-bit format, and would differ only for a component of -2^17, which no unit produces.

The test draws its inputs with ``dv/unit/precoder/precoder_cases.py`` into the build folder. For each RB it draws a channel of one kind, runs the ingress, Gram and layer-scaling steps of ``doc/arithmetic.rst`` and takes X as the correctly rounded double-precision inverse of A' (of A' plus the loading for a loaded RB). X is therefore a valid inverse in the Cholesky engine's format, but not that engine's bit-true output. One group of 12 RBs takes X instead from the Gram array and Cholesky engine of the C++ model, which loads both of its RBs with identical users. The kinds are:

- Gaussian channels at 0 to 30 dB SNR, and layers spread over up to 40 dB,
- channels near full scale, channels of a few LSB, a zero column and a clipped value,
- a loaded inverse at zero noise, two identical users (loaded), and a failed inverse (X = 0),
- arbitrary inputs anywhere in their formats, which reach both shift limits and every saturation and are held bit-exact only.

Expected blocks come from ``dv/unit/precoder/precoder_model.py``, written from ``doc/arithmetic.rst``. The C++ model in ``dv/model`` is written separately from the same text, and ``dv/unit/precoder/precoder_compare.cpp`` requires it to give the same blocks as the Python model before the design runs, and the same blocks as the design on the first run of every group afterwards. One group stalls 30% of the cycles of both links and of the output. One job is aborted 400 cycles into its six RBs, and the test requires that the unit goes idle, that at most 8 of its lines leave after the abort, and that the next group is bit-exact. A reset 1,500 cycles into a group of (64, 16) RBs is followed by a new group from the first cycle after it, and every register of the unit starts from a random value.

Synthesis of the units
----------------------

The full-size run and its table below were taken on the RTL of this release, and so were the demapper's and the packer's unit runs. The other unit runs of this section and the figures of the two sections before it were taken on the RTL before the packer's gathers of floor(64 / U) RBs, the scheduler's 1,024-word window banks and the removal of every read past the end of an array. They have not been taken again on the current RTL, and ``doc/known_issues.rst`` lists what is open.

``make synth`` on the full-size default build (``rtl/kt_mud.f``, ``TOP=kt_mud``), with every unit including the IDFT, the transform pass, the precoder export and its taps, and the small-matrix engine with equalization and steps on one array, gives 4,865,754 cells (833,513 registers) and 1.08 mm^2 of cell and macro area on the RTL of this release with the read manager's fix. By the synthesis estimate, which counts wires, the clock tree and the buffers that layout adds, it meets 3,125 ps at the slow corner with 69 ps to spare. The latest path of the estimate is the final sum of a dot-product lane of the small-matrix engine (``u_sme.g_lane[2].u_dot.sum_i[40]``). The run took 11.4 minutes and 17.9 GB with ``JOBS=4``. Before the fix the same run gave 4,858,514 cells and 20 ps to spare, and its netlist missed the clock in five units, the small-matrix engine by 49.6 ps and the precoder by 19.6 ps among them, which shows the spread of synthesis results between runs. On the earlier RTL it gave 4,848,727 cells, 1.05 mm^2 and 102 ps to spare.

Timed on the netlist itself with ideal clocks and unbuffered nets, three units miss the clock, and every other unit and the ports meet it. ``make synth-paths`` times that netlist again and reports the path to the worst endpoint of every instance of the top (about 7 minutes and 4.1 GB). Endpoints are register data pins, RAM macro inputs and output ports, grouped by the instance that holds them, and the two generate blocks of the top are split into their instances. The arbiters and the transform mux hold only their grant registers, so their logic shows up in the paths of the units around them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Netlist slack
     - Worst path and cause
   * - ``g_idft.u_dfts_pass`` (transform pass and IDFT)
     - -12,190.2 ps
     - From the IDFT's token register (``u_idft.token[44]``) into the shift select of the first stage's banks (``bank_shift``). One inverter of the smallest size drives 328 loads unbuffered. Synthesis reports six nets that drive many register pins, one of them 440 pins in the first stage, and leaves their buffers to layout. The routed transform pass meets setup with +331.7 ps at WC (section "Layout of the units").
   * - ``u_bp_sched``
     - -2,567.2 ps
     - From a window write address of the input stage (``u_input.port_addr[6]``) into the write address pins of the window macros. One inverter of the smallest size drives 160 macro pins unbuffered. The routed scheduler meets setup with +1,129.2 ps at WC.
   * - ``g_precoder.u_chan_tap``
     - -440.7 ps
     - From the write pointer of the tap's RAM FIFO (``u_fifo.g_ram.wr_ptr[0]``) into the pointer's next value, behind one inverter of the smallest size with 70 loads. The routed precoder with its taps meets setup with +563.8 ps at WC.
   * - ``u_chol``
     - +70.4 ps
     - A split product in the factorization of core 1 (``u_factor.r8`` to ``u_factor.part9``).
   * - ``u_demap``
     - +85.0 ps
     - Partial products of a lane (``g_lane[2]``, ``weight5`` to ``part6``).
   * - ``u_gram``
     - +89.9 ps
     - Into the diagonal of the scaling stage (``u_scale.finish_bank`` to ``u_scale.a_diag``), a ripple chain of 37 adder cells among 51.
   * - ``g_precoder.u_precoder``
     - +130.8 ps
     - A product of the MAC lanes (``u_mac.x_row`` to ``u_mac.products``).
   * - ``u_sme``
     - +154.9 ps
     - From a stored upper row of the step engine's loader into a square of the initializer (``u_init.square1``).
   * - ``u_pack``
     - +270.2 ps
     - The statistics product (``u_stat.operand_count_q`` to ``u_stat.product_q``).
   * - ``u_tile_fetch``
     - +718.3 ps
     - The 40-bit sample address increment (``smp_addr``).
   * - ``g_precoder.u_inv_tap``
     - +756.3 ps
     - From the read pointer of the scheduler's feed FIFO into the fork state of the tap (``u_fork.second_taken``).
   * - ``u_job_queue``
     - +839.4 ps
     - From a descriptor word into the descriptor check (``u_desc_check.s1_qmax``).
   * - ``u_regs``
     - +846.0 ps
     - From the input ``apb_pstrb[0]`` into the error log (``log_mem``).
   * - Ports
     - +877.1 ps
     - From the input ``apb_pstrb[0]`` to ``apb_pslverr``.
   * - ``u_dma_chn``
     - +1,292.2 ps
     - From the job queue's fetch index into the split address.
   * - ``u_ingress``
     - +1,373.9 ps
     - Within the stream stage, from ``u_stream.sc.flags`` to ``u_stream.sc.y``.
   * - ``u_dma_wr``
     - +1,423.2 ps
     - From the error event flags into the service post register.
   * - ``u_dma_smp``
     - +1,495.0 ps
     - From the ID of a read beat into an ID timer.
   * - ``g_idft.u_dfts_mux``, ``u_chn_arb``, ``g_idft.u_smp_arb``
     - +2,078.4, +2,309.2 and +2,747.0 ps
     - Their grant registers.

The misses are set by fan-out on unbuffered nets and by ripple chains that the estimate accepts, which layout buffers and resizes. ``make synth`` lists the ten worst paths of the netlist, all in the IDFT.

Each unit below was also synthesized alone, with the command in its row. Such a run has its own synthesis estimate, and the netlist figure is the worst slack of the unit timed with ideal clocks and unbuffered nets.

.. list-table::
   :header-rows: 1

   * - Unit and command
     - Netlist
     - Estimate
     - Worst netlist path
   * - Scheduler, ``make synth TOP=kt_bp_sched_flat RTL_F=syn/kt_bp_sched_flat.f``
     - +104.9 ps
     - +377 ps
     - Read address of a window bank from the Cholesky request reader.
   * - Gram array, ``make synth TOP=kt_gram_flat RTL_F=syn/kt_gram_flat.f``
     - +221.5 ps
     - +52 ps
     - Products of the array lanes. The latest path of the estimate is the level-5 adder of the antenna tree.
   * - Small-matrix engine, ``make synth TOP=kt_sme_flat RTL_F=syn/kt_sme_flat.f``, on the equalization engine alone before equalization and steps shared one array (not run since)
     - +97.5 ps
     - +54 ps
     - The product of the noise term and the diagonal in the gain unit, which is shifted in the same stage. It is the latest path of the estimate too. The product has no stage of its own, because the early output of the gain, which releases a buffer at U = 1, would come a cycle later. The effect on the rate at U = 1 is read from the design and has not been simulated.
   * - Step engine, synthesized alone behind a wrapper that the shared array has since removed
     - +83.5 ps
     - +106 ps
     - Sum of the three chunk products of a term of F in the initializer, shifted by 2 (17 - qa_i).
   * - Cholesky core, ``make synth TOP=kt_chol_core RTL_F=syn/kt_chol_core.f PARAMS=Contexts=3``
     - +121.7 ps
     - +357 ps
     - The refined estimate of the reciprocal square root in the factorization tail, an 18 x 19 product of the seed and the Newton factor. The latest path of the estimate is the same.
   * - Demapper lane, ``make synth TOP=kt_demap_lane RTL_F=syn/kt_demap_lane.f``
     - +169.0 ps
     - +314 ps
     - The input port budget of the unit run. The partial products have 233 ps.
   * - Demapper, ``make synth TOP=kt_demap_flat RTL_F=syn/kt_demap_flat.f``, on this RTL (+150.3 ps and +228 ps on the earlier RTL)
     - +132.6 ps
     - +60 ps
     - Partial products of a lane (``weight5`` to ``part6``).

The estimate, not the netlist figure, decides how synthesis builds a path. Wherever its estimate still meets the clock it builds the smallest adder, a ripple chain, so the netlist figures are set by chains that the estimate accepts, and they move by 100 ps or more from run to run. The synthesis trades spare time on every path for area down to its estimate margin, so a fix of one path moves the worst netlist path to another adder rather than leaving margin. We keep such chains short in every unit:

- In the step engine every rounding is split into a stage that shifts and saturates and a stage that adds the rounding bit, P is added in two halves, operand selects are registered ahead of the multipliers, and every operand bit of a multiplier drives one multiplier. Each half of each P buffer is written from a register copy of its own. The estimate ranged from +22 to +130 ps between runs that differed only in register copies.
- The small-matrix engine's lanes register two copies of their operands, and its Y RAM address needs no adder.
- The demapper's input register and the gain operands of the small-matrix engine load on every cycle, so the handshake from the unit before does not enable several hundred flops.
- The Gram array registers each beat of its link before writing it into its 115 kbit of operand banks, for the same reason, and its level-5 adder takes its four inputs as two pairs.
- Every wide product of the Cholesky core's lanes and tails is split in both operands, so that no partial product has an operand wider than 17 bits (13 x 13 in the lanes, 17 x 9 in the factorization tail and 16 x 12 in the substitution tail). Each multiplier reads operand registers of its own, a copy of both MAC operands per complex partial product, four copies of r 2^k per lane, and a stage of copies of the reciprocal square root in the factorization tail.

The Cholesky core takes 53,044 um^2 and 45,500 registers in its unit run. Its worst netlist path lies inside the shared reciprocal square root (``u_factor.u_rsqrt``), and the split products follow at +189.8 ps. A build of the same text with another seed of the synthesis order, outside make, gave +150.3 ps and +316 ps.

The small-matrix engine with equalization and steps on the shared array and banked step storage synthesizes to 1,043,484 cells, 194,994 registers, 55 macros of 32 x 46 and 154,113 um^2 (``make synth TOP=kt_sme_flat RTL_F=syn/kt_sme_flat.f``). The estimate meets 3,125 ps with 19 ps to spare. The netlist misses it in the first product and shift of the gain (``u_gain.raw_term1``), which has 115.1 ps of netlist slack when the gain is synthesized alone. The step sequencer's group plan (+76.8 ps) and the initializer's squares (+50.0 ps) meet the clock in the same run. The plan is made from the group's start rather than from lane to lane, and the squares take the rows as stored, from registers.

Synthesized alone behind its flat-port wrapper (``make synth TOP=kt_pack_flat RTL_F=syn/kt_pack_flat.f``), the packer takes 55,455 cells (13,212 registers) and 69,306 um^2 of cell and macro area on this RTL. Its two ``kt_pack_lines`` queues hold 525-bit lines, which ``kt_fifo`` places in two-port RAMs. The synthesis estimate meets 3,125 ps with 47 ps to spare. The netlist's worst path runs from the context port, which the wrapper gives an input delay of 625 ps, through the context select and the three-operand sum of a layer's LLR base in ``kt_pack_pass`` (-336.4 ps). The worst path from a register (``make synth-paths TOP=kt_pack_flat``) runs from the stage-1 tag of ``kt_pack_pass`` (``p1_tag``) through the same select and sum (-211.4 ps). On the earlier RTL, with a precoder queue of eight lines, the run gave 54,376 cells, 34,847 um^2 and an estimate with 212 ps to spare, and paths from the first-beat flag of ``kt_pack_pass`` through its emit decision into the output stage of the line queue missed by up to 114 ps on unbuffered nets of high fanout.

The transform pass synthesized alone with its IDFT (``make synth TOP=kt_dfts_pass RTL_F=rtl/idft/kt_dfts_unit.f``, on the 21-bit IDFT) meets 3,125 ps on its netlist before placement with 14.8 ps to spare (in the IDFT's output normalization) and by the synthesis estimate with 69 ps, with 275,657 cells. Its scratch reader keeps the filled flag of its read slot in a register of its own, found for both next slots and chosen by the slot advance, because the flag lookup ahead of the read enable had missed the clock by 286.9 ps.

The IDFT's slack is small against the spread of synthesis results. With 21-bit values, widening the butterfly hold registers alone moved the worst slack of a path in the output buffer, which that change does not touch, from 143.0 to 96.5 ps, and the worst netlist slack of the last stage moved between -36.5 and +96.1 ps with changes of the lane product split alone (unit runs of ``make synth``). Synthesis of the IDFT reports six nets that drive many register inputs, the largest 370 of them, and leaves their buffers to layout.

Layout of the units
-------------------

Each unit is synthesized alone and laid out by the stock flow with ``syn/config.mk`` and ``syn/constraints.sdc`` at 3,125 ps, and timed after routing on the extracted wires at the slow (WC) and fast (BC) ASAP7 corners. Every unit is run by ``make pnr PNR_UNITS=<unit>``, with the Gram array at 64 lanes and the Cholesky core with three contexts (``PNR_PARAMS_<unit>`` in the Makefile). The cell count leaves out taps and fill. A routed unit has every signal net with a wire, and the router's rule and antenna counts are zero.

Rows marked "current RTL" were taken on the RTL of this release with ``JOBS=3`` on a machine shared with other runs, where the Gram array took 22.9 minutes and 9.3 GB, the transform pass with its input mux 9.2 minutes and 6.0 GB, the scheduler 8.9 minutes and 3.5 GB, the Cholesky core 7.6 minutes and 5.1 GB with its abstract, the whole Cholesky engine 7.5 minutes and 6.2 GB, the ingress 6.6 minutes and 4.3 GB, the precoder with its taps 5.1 minutes and 3.9 GB, the packer 3.0 minutes and 2.0 GB, the read manager 57 s and 0.5 GB and the fetch unit 41 s and 0.6 GB. The small-matrix engine took 21.2 minutes and 15.4 GB with ``JOBS=4``. The IDFT is laid out inside the transform pass and has no row of its own. The flow keeps the database of every stage, some 8 GB for a unit of 300,000 cells, so the layout of every unit needs about 50 GB of disk.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (macros)
     - Routing
     - Setup slack and TNS, WC / BC
     - Hold slack and TNS, WC / BC
   * - ``kt_demap_flat`` (the whole demapper), current RTL
     - 118,975 (0)
     - 136,050 nets, 0 open, 0 rule errors
     - +754.4 / +1,768.7 ps, TNS 0 / 0
     - +41.8 / +14.2 ps, TNS 0 / 0
   * - ``kt_demap_lane`` (one lane of the demapper), current RTL
     - 24,327 (0)
     - 28,559 nets, 0 open, 0 rule errors
     - +738.4 / +1,633.4 ps, TNS 0 / 0
     - +52.5 / +20.4 ps, TNS 0 / 0
   * - ``kt_chol_core`` (three contexts, routed on M2 to M6), current RTL
     - 338,750 (40)
     - 395,227 nets, 0 open, 0 rule errors
     - +871.5 / +1,680.7 ps, TNS 0 / 0
     - +6.3 / +8.6 ps, TNS 0 / 0
   * - ``kt_chol_flat`` (the whole Cholesky engine, five cores as hard macros), current RTL
     - 115,180 (5)
     - 119,372 nets, 0 open, 0 rule errors
     - +23.8 / +1,190.4 ps, TNS 0 / 0
     - +73.0 / +29.4 ps, TNS 0 / 0
   * - ``kt_sme_flat`` (equalization and steps on one array), current RTL
     - 1,254,740 (55)
     - 1,323,937 nets, 0 open, 0 rule errors
     - +442.9 / +943.5 ps, TNS 0 / 0
     - +48.8 / +13.0 ps, TNS 0 / 0
   * - ``kt_pack_flat``, current RTL
     - 68,182 (56)
     - 74,394 nets, 0 open, 0 rule errors
     - +258.2 / +1,470.1 ps, TNS 0 / 0
     - +52.7 / +19.4 ps, TNS 0 / 0
   * - ``kt_dma_wr_flat``, current RTL
     - 14,636 (0)
     - 15,329 nets, 0 open, 0 rule errors
     - +1,852.5 / +2,164.9 ps, TNS 0 / 0
     - +12.3 / +34.2 ps, TNS 0 / 0
   * - ``kt_dfts_pass_flat`` (with its IDFT and the demapper input mux), current RTL
     - 361,542 (283)
     - 425,998 nets, 0 open, 0 rule errors
     - +331.7 / +1,373.0 ps, TNS 0 / 0
     - +38.5 / +12.3 ps, TNS 0 / 0
   * - ``kt_dma_rd_flat`` (1,024-bit data), current RTL
     - 18,205 (0)
     - 19,355 nets, 0 open, 0 rule errors
     - +1,787.4 / +2,152.1 ps, TNS 0 / 0
     - +47.7 / +33.1 ps, TNS 0 / 0
   * - ``kt_ctl_flat`` (registers and job queue), current RTL
     - 29,017 (0)
     - 29,770 nets, 0 open, 0 rule errors
     - +1,136.7 / +1,522.7 ps, TNS 0 / 0
     - +30.3 / +30.4 ps, TNS 0 / 0
   * - ``kt_bp_sched_flat``, current RTL
     - 150,608 (210)
     - 165,469 nets, 0 open, 0 rule errors
     - +1,129.2 / +1,651.5 ps, TNS 0 / 0
     - +50.7 / +13.5 ps, TNS 0 / 0
   * - ``kt_precoder_flat`` (with its channel and inverse taps), current RTL
     - 185,505 (234)
     - 223,449 nets, 0 open, 0 rule errors
     - +563.8 / +1,439.5 ps, TNS 0 / 0
     - +31.7 / +13.2 ps, TNS 0 / 0
   * - ``kt_ingress_flat``, current RTL
     - 276,900 (36)
     - 287,801 nets, 0 open, 0 rule errors
     - +1,323.4 / +1,597.2 ps, TNS 0 / 0
     - +46.9 / +13.3 ps, TNS 0 / 0
   * - ``kt_gram_flat`` (64 lanes), current RTL
     - 751,204 (20)
     - 793,916 nets, 0 open, 0 rule errors
     - +661.0 / +1,873.1 ps, TNS 0 / 0
     - +55.9 / +12.9 ps, TNS 0 / 0
   * - ``kt_fetch_flat`` (tile fetch and both read arbiters), current RTL
     - 3,235 (0)
     - 5,718 nets, 0 open, 0 rule errors
     - +583.3 / +1,539.6 ps, TNS 0 / 0
     - +45.8 / +37.0 ps, TNS 0 / 0

The hold repair of every unit but the small-matrix engine stays below 5% of its cells. The counts come from the repair logs of the layouts in the table, after the clock tree and after global routing together. The demapper lane was counted on a second layout with the same figures as its row.

.. list-table::
   :header-rows: 1

   * - Unit
     - Hold buffers
     - Share of the cells
   * - ``kt_demap_flat``
     - 2,463
     - 2.1%
   * - ``kt_demap_lane``
     - 182
     - 0.75%
   * - ``kt_chol_core``
     - 11,996
     - 3.5%
   * - ``kt_chol_flat``
     - 408
     - 0.4%
   * - ``kt_sme_flat``
     - 85,664
     - 6.8%
   * - ``kt_pack_flat``
     - 2,232
     - 3.3%
   * - ``kt_dma_wr_flat``
     - 120
     - 0.8%
   * - ``kt_dfts_pass_flat``
     - 2,730
     - 0.8%
   * - ``kt_dma_rd_flat``
     - 0
     - 0%
   * - ``kt_ctl_flat``
     - 650
     - 2.2%
   * - ``kt_bp_sched_flat``
     - 2,121
     - 1.4%
   * - ``kt_precoder_flat``
     - 4,655
     - 2.5%
   * - ``kt_ingress_flat``
     - 4,664
     - 1.7%
   * - ``kt_gram_flat``
     - 21,367
     - 2.8%
   * - ``kt_fetch_flat``
     - 1
     - 0.03%

The scheduler, the transform pass, the precoder, the read manager and the ingress owe their low counts to port budgets per corner, and the scheduler, the transform pass, the precoder, the packer and the small-matrix engine to a skew limit on the tree. Without them the scheduler and the transform pass inserted 21,880 and 19,342 hold buffers (12.8% and 5.1%), the precoder with its taps 23,169 (11.4%), the packer 15,084 (18%), the read manager 1,290 (6.6%) and the ingress 18,519 (6.4%).

On the earlier RTL, with window banks of 928 words, the laid-out scheduler held 186 macros of 64 x 64 and 14 of 32 x 46 in a core at 30% utilization (``syn/kt_bp_sched_flat.mk``), about 73,600 um^2 of macros with halos. On the current RTL the window takes 196 macros, and the unit still routes clean at 30% utilization with 210 macros. Its clock tree is built with ``-max_skew 40`` and reaches its 28,818 sinks between 522 and 535 ps at WC on the placement. With port budgets from the earliest clock arrival over both corners, which is 299 ps at BC, every input path at WC meets a register clock about 225 ps later than its budget assumes, and the hold repair inserted 21,880 buffers (12.8% of 170,573 cells, against 45,043 on the earlier RTL without the skew limit), most of them on paths from the input ports into the write data pins of the step rows macros. ``syn/kt_bp_sched_flat.mk`` therefore counts the port budgets per corner (``PORT_BUDGET_PER_CORNER=1``), as the small-matrix engine does, and the repair then inserts 2,121 hold buffers (152 after the clock tree and 1,969 after global routing), 1.4% of the 150,608 cells. The table gives that layout (``make pnr PNR_UNITS=kt_bp_sched_flat JOBS=3``, 4.8 minutes and 3.4 GB). The platform has no larger two-port macro that routes clean. The 128 x 64 register file has M4 power pins 24 nm from its edge pins, where wide M4 needs 72 nm, and a layout of the window banks alone kept 6,610 rule errors on 128 x 64 macros and routed clean on 64 x 64 ones. The RAM wrapper therefore does not offer that macro, and in the full design the precoder's channel tap FIFO takes 68 macros of 64 x 64 instead of 34 of 128 x 64.

The transform pass holds 260 RAM macros of 128 x 64 and 23 register files of 32 x 46, each with its signal pins along one edge. The macro placer packs them about 2 um apart over the whole die, with a pin edge facing the gap in 220 of the 230 pairs of neighbouring macros, and global routing of that placement stopped on congestion (22,940 overflowing edges), every overflowing gcell within 3 um of a macro and most of them on M6 and M7. ``syn/macro_columns.tcl`` therefore places the macros in columns whose pin edges face channels of standard cells (13 columns of 23 and 7 channels of 42.3 um on a 540 x 540 um die), and the unit routed in 28.5 minutes and 6.1 GB on the earlier RTL. The IDFT alone was laid out with the same column placement on the earlier RTL, and is now laid out only inside the transform pass. On the current RTL the clock tree of the transform pass is built with ``-max_skew 40`` (``syn/kt_dfts_pass_flat.mk``) and reaches its 52,909 sinks between 542 and 556 ps at WC on the placement. With port budgets from the earliest arrival over both corners the hold repair inserted 19,342 buffers (5.1% of the cells, against 29,792 on the earlier RTL without the limit). The worst endpoints of the first repair are write data pins of the read buffer's macros (WNS -183.5 ps at WC), and the port budgets count from the earliest arrival of 312 ps at BC, as in the scheduler. ``syn/kt_dfts_pass_flat.mk`` therefore counts the port budgets per corner as well, and the repair then inserted 1,721 hold buffers (205 after the clock tree and 1,516 after global routing), 0.5% of 359,283 cells, with setup +387.5 / +1,435.3 ps and hold +45.1 / +17.1 ps. Without the setting the layout had 376,883 cells, setup +387.3 / +1,457.3 ps and hold +38.8 / +16.5 ps. The unit now also holds the demapper input mux, which takes the engine's beats and sends the demapper's as ports, and it is laid out with the same settings. Its tree reaches its 52,911 sinks between 499 and 517 ps at WC, and the repair inserts 2,730 hold buffers (437 after the clock tree and 2,293 after global routing), 0.8% of the 361,542 cells. The table gives that layout (``make pnr PNR_UNITS=kt_dfts_pass_flat JOBS=3``). Its worst setup path at WC runs through the carry of an accumulator in the IDFT stage ``g_stage[1]``.

The precoder unit holds the channel tap, the inverse tap and the precoder, wired as in the top. The channel tap's buffer adds 68 register files of 64 x 64 to the 166 macros of the precoder, and the core sized at 40% utilization (a die of 355 x 355 um) routes them with the flow's own macro placement. Built without a skew limit, the clock tree reached its 23,762 sinks between 313 and 598 ps at WC, and the hold repair inserted 19,045 buffers after the clock tree and 4,124 after global routing, 11.4% of 204,048 cells. The worst endpoints before the repair were the registers of the channel tap's beat stage, which take 1,044 input ports straight (-331.5 ps). ``syn/kt_precoder_flat.mk`` therefore builds the tree with ``-max_skew 40`` and counts the port budgets per corner. The tree then reaches its sinks between 436 and 467 ps at WC, and the repair inserted 2,841 hold buffers (868 after the clock tree and 1,973 after global routing), 1.5% of 183,691 cells. That layout met hold at BC with only +1.8 ps, on paths from the write registers of the X slot RAMs (``xw_data``) through one inverter into the write data of their macros, whose clock arrives about 22 ps after the register's. Without the two settings the unit had met hold at BC with +11.6 ps and setup with +592.0 / +1,275.6 ps. The file therefore also sets a hold margin of 20 ps for the repair, which then inserts 4,655 hold buffers (3,201 after the clock tree and 1,454 after global routing), 2.5% of the 185,505 cells, and the worst hold path at BC, on the same kind of path, has +13.2 ps. The table gives that layout (``make pnr PNR_UNITS=kt_precoder_flat JOBS=3``).

The fetch unit holds the tile fetch and the arbiters in front of the two read managers. Each arbiter passes the read data of its manager to both of its requesters, so the unit has about 7,460 ports, nearly all of them data, and ``syn/kt_fetch_flat.mk`` gives it a die of 220 x 220 um for their pins. Its hold repair inserts one buffer, after global routing. Its job link gained the count of status word 0x1C, which the tile fetch does not read, and the unit laid out again on that RTL gave exactly the figures of its row.

The small-matrix engine is laid out on a die of 600 x 600 um. The clock tree is built with ``-max_skew 40`` (``syn/kt_sme_flat.mk``) and reaches its 195,103 sinks between 624 and 636 ps at WC on the placement, against 507 to 963 ps for the tree built without a limit. On the earlier RTL the layout without a hold margin missed hold at BC by 4.2 ps (TNS -11.7 ps) on six endpoints, from the input port ``mat_data[132]`` into the write data of a Y RAM macro, from X RAM entries into their read registers and from a FIFO write pointer into its macro. The repair after global routing had ended at +14.2 ps on the wires of global routing, and the routed wires took about 18 ps of it. With a hold margin of 25 ps the repair inserted 1,828 hold buffers (441 after the clock tree and 1,387 after global routing), 0.16% of the cells, on the RTL before the engine's two-side discard of aborted beats. On the current RTL the same margin ended the repair after global routing at +25.0 ps with 8,636 buffers, and the routed unit missed hold at BC by 8.7 ps (TNS -21.3 ps) on register paths of the step pipeline (``meta``) and of the step storage's read registers, where the routed wires took about 34 ps from the repair's figure. ``syn/kt_sme_flat.mk`` therefore keeps a margin of 45 ps. The table gives that layout (``make pnr PNR_UNITS=kt_sme_flat JOBS=4``, 43 minutes and 15.6 GB at its peak, on a machine shared with a CI run). It meets hold with +48.8 / +13.0 ps, but the repair after the clock tree found 77,488 endpoints below the margin and inserted 78,307 buffers, and 7,357 more after global routing, 85,664 in all (6.8% of the cells), because most register paths of the engine hold between 25 and 45 ps at BC. ``make hold-trace HOLD_UNIT=kt_sme_flat`` puts 62,450 of them on paths from an entry of a flop array to an entry of the same array (the step storage's P, W and R banks, the A, Z and upper-triangle banks of the step load and the X RAM of the equalization), and 1,864 on the step pipeline ``meta``. A margin between the two has not been tried.

The Cholesky core is routed on M2 to M6 only (``syn/kt_chol_core.mk``), so that the whole engine can pass over it on M7. Its row comes from ``make pnr PNR_UNITS=kt_chol_core JOBS=3``, which took 7.6 minutes and 5.1 GB with the abstract, and its hold repair inserted 11,996 buffers (8,028 after the clock tree and 3,968 after global routing), 3.5% of its cells. The same target on M2 to M7, as the core was laid out before, gave exactly the figures of the earlier row (337,303 cells, 393,862 nets, setup +871.2 / +1,721.0 ps, hold +36.4 / +14.2 ps) with 9,739 hold buffers (2.9%).

The whole Cholesky engine (``kt_chol_flat``, a wrapper with flat ports around ``kt_chol``) is laid out hierarchically, because a flat layout of its five cores would hold about 1.7 million cells. The layout of the core also writes its abstract (``PNR_ABSTRACTS`` in the Makefile, target ``abstract-<unit>`` in ``tools/tools.mk``), which the engine reads as a hard macro:

- A LEF of 367.1 x 367.1 um with 1,214 signal pins on M4 and M5 and the supply pins on M6. Every layer from M1 to M6 is blocked over the whole core, so the glue logic and its wires stay in the channels around the cores, and only M7 passes over them.
- One Liberty model for WC and one for BC, each written on the routed core with its extracted wires. A model holds the setup and hold checks at the core's input pins, the clock-to-output arcs of its outputs and the insertion delay of the core's own clock tree (378 to 858 ps at WC, 237 to 488 ps at BC).

The synthesis of the engine keeps ``kt_chol_core`` as a black box and reads the WC model, so that each of the five instances is a cell ``kt_chol_core``. The layout reads each model in its own corner (``syn/kt_chol_flat.mk``). Every path into and out of a core is therefore timed at WC and at BC against the arcs of the routed core, from the core's clock pin through its own tree, and the paths inside a core are those of the core's row. Wires of the engine pass over a core only on M7, and their coupling to the core's own wires below is in neither the model nor the extraction of the engine. The supply grid of the engine (``syn/pdn_cores.tcl``) adds M7 straps over the whole die, which reach the M6 supply pins of each core through 2,312 vias for each of VDD and VSS. The engine's target needs the core's abstract. It depends on the core's layout when both units are in ``PNR_UNITS`` and on the abstract otherwise.

The engine's row comes from ``make pnr PNR_UNITS=kt_chol_flat JOBS=3`` (7.5 minutes and 6.2 GB). Its cell count is the logic around the cores alone, and each of the five macros holds the 338,750 cells of the core's row. The hold repair inserted 408 buffers (9 after the clock tree and 399 after global routing), 0.4% of the cells. The worst setup path at WC runs from the done flag of the third core through the completion pick to the accept input of the first (+23.8 ps), and the next ones are of the same kind. The floorplan is drawn for that path:

- The cores stand in two rows on a die of 1,350 x 1,020 um, three above and two mirrored below a middle channel of 100 um, with 60 um between the cores of a row (``syn/chol_cores.tcl``). The core's own layout put its context pins in the middle of its bottom edge, most of its A' pins along its top edge and its X pins along its left edge, so every context pin faces the middle channel. The completion pick runs from the done flags of every core through the round-robin choice and the queue's ready to the accept input of every core in one cycle. The core's model gives that path about 1,100 ps from the clock pin to the done flag and a setup time of about 690 ps at the accept input at WC, which leaves about 1,300 ps for the pick and the wires.
- The request pins stand on the left edge and the response pins on the right edge at the height of the middle channel, and the request ready on the bottom edge below the middle (``syn/kt_chol_flat_pins.tcl``).
- The clock tree ignores the insertion delay of the cores and is built with a skew limit of 40 ps. It reached its sinks between 710 and 723 ps at WC on the placement.
- Global routing may leave overflow to detailed routing (``-allow_congestion``). It ended with three horizontal and two vertical edges over capacity, which detailed routing cleared.

Earlier floorplans failed as follows. With the cores in one row the pick missed setup at WC by 320.6 ps (TNS -2,023.3 ps) over about 1,600 um of wire from the last core to the first. A tree that matched the glue registers to the cores' internal delay clocked them up to 890 ps after the cores' clock pins, the earliest outputs of the cores then missed hold at those registers, and the hold repair inserted 63,865 buffers. With 40 um between the cores of a row, and 559 response pins left by the pin placer on the top edge above that channel, global routing overflowed (3,954 nets across 3,546 tracks). With 80 um between the cores and the request ready on the left edge the layout routed clean and met hold, but missed setup at WC by 23.4 ps (TNS -58.7 ps) on the pick from the first upper core to the last and on the request ready.

On the earlier RTL the packer missed hold at the slow corner by 4.6 ps (TNS -6.6 ps) without a margin, from a line buffer macro's read data through one cell into a FIFO register whose clock arrives about 240 ps later (``make pnr PNR_UNITS=kt_pack_flat`` with the margin removed, 87,855 cells, setup +234.4 / +1,414.5 ps). On the current RTL a margin of 20 ps still left -1.0 ps (TNS -1.0 ps) at the slow corner, on one path from the lane input ``llr_lane[101]`` into the fill skid buffer, which had +20.1 ps on the wires of global routing (84,515 cells, setup +47.3 / +1,332.2 ps, hold +17.1 ps at BC). A hold margin of 40 ps was therefore set for the repair. With that margin and one port budget over both corners the packer met hold with +38.9 / +28.5 ps but setup at WC with only +7.4 ps (92,758 cells), and the hold repair after clock tree synthesis stopped at its buffer limit (about 16,190 buffers). With the port budgets counted per corner it met setup at WC with +105.8 ps and hold with +14.8 / +25.7 ps (81,826 cells), but held 15,084 hold buffers (13,197 after the clock tree and 1,887 after global routing), 18% of its cells. Its tree reached the clock pins between 224 and 543 ps at WC, the read clocks of the precoder line queue's macros first, and the budgets per corner counted from one of those pins, about 300 ps ahead of most registers. ``make hold-trace HOLD_UNIT=kt_pack_flat`` groups the buffers by the nearest start and end of each chain. The table gives that layout and two with the tree built with ``-max_skew 40``, as in the scheduler, the first with the margin kept at 40 ps and the second with 25 ps.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - No skew limit, 40 ps
     - Skew limit, 40 ps
     - Skew limit, 25 ps
   * - Input ports (3,048 buffers on ``stat_record``, 1,148 on ``ctx_table`` and 382 on ``ctx_err`` without the limit)
     - Registers, mostly the statistics skid buffer and the record and address registers
     - 5,430
     - 348
     - 24
   * - ``prec_data``
     - Write data of the precoder line queue's macros
     - 2,723
     - 1,138
     - 894
   * - Read data of the two line queues' macros
     - Their output stage registers (``stage_data``)
     - 1,633
     - 0
     - 0
   * - Registers
     - Registers of the same group, such as FIFO entries and total registers that keep their value
     - 4,370
     - 1,139
     - 0
   * - Registers
     - Other registers
     - 547
     - 157
     - 0
   * - Registers
     - Write data and address pins of the gather banks and the line queues' macros
     - 381
     - 729
     - 330
   * - All
     -
     - 15,084 (18%)
     - 3,511 (5.0%)
     - 1,248 (1.8%)

With the limit the tree reaches its sinks between 395 and 417 ps at WC on the placement, and the budgets count from a register. The limit alone removed most of the buffers on the inputs and every one behind a macro's read data. The buffers left on register paths with 40 ps were single buffers on a register that keeps its value or on the entries of a FIFO, padded up to the margin. The layout with the limit and 40 ps held 70,515 cells, with setup +320.7 / +1,435.6 ps and hold +52.3 / +23.8 ps. ``syn/kt_pack_flat.mk`` now sets the limit and a margin of 25 ps, still above the 21 ps that the lane inputs lost after routing (``make pnr PNR_UNITS=kt_pack_flat JOBS=3``, 3.0 minutes and 2.0 GB). That layout held 1,248 hold buffers (882 after the clock tree and 366 after global routing), 1.8% of its 68,252 cells. The packer was laid out again with the same settings once its start took over the count of status word 0x1C from the job queue, and the table of units gives that layout (``make pnr PNR_UNITS=kt_pack_flat JOBS=2``), with 2,232 hold buffers (891 after the clock tree and 1,341 after global routing), 3.3% of its 68,182 cells. Nearly all of them lie between a register or ``prec_data`` and the write data of a macro, because the macros' Liberty asks 50 ps of hold on their data pins, against at most about 13 ps for a register. Its worst hold paths at WC run from ``stat_record`` into the statistics skid buffer and at BC from ``prec_data`` into a line queue macro, and setup at WC rose from +105.8 to +303.1 ps. The precoder with its taps keeps a hold margin of 20 ps and the small-matrix engine one of 25 ps, and the other units are laid out without a margin.

We time the ports after clock tree synthesis with the budgets of ``syn/constraints.sdc`` moved by the earliest clock arrival at the unit's own registers (``syn/port_budget.tcl``). Each port meets a register of a neighbouring unit on the same clock tree, and without the move every input misses hold by the whole insertion delay. At 64 lanes the Gram array missed hold by 457 ps on its inputs on the ideal-clock budgets, and the repair had inserted 74,815 delay buffers before the run was stopped. The move is the earliest arrival over both corners. The small-matrix engine, the scheduler, the transform pass, the precoder, the packer, the read manager and the ingress count their budgets from the arrival at their earliest register clock pin in each corner instead (``PORT_BUDGET_PER_CORNER=1`` in their files under ``syn/``), because their trees are about 90 to 245 ps slower at WC than at BC and every input would meet its register that much later than its budget assumes.

The two DMA managers and the ingress were laid out again to count their hold buffers (``make pnr PNR_UNITS=<unit> JOBS=3``), and every figure of their rows came out as before. The registers with the job queue are counted on the layout of their row in the table of units (``JOBS=2``). Their port budgets moved by the earliest clock arrival over both corners. The table gives the buffers that the repair logs report after the clock tree and after global routing, and the largest groups that ``make hold-trace HOLD_UNIT=<unit>`` finds on the routed netlist.

.. list-table::
   :header-rows: 1

   * - Unit
     - Hold buffers (after the tree, after global routing)
     - Share of the cells
     - Largest groups, from start to end
   * - ``kt_dma_rd_flat``
     - 1,290 (1,081, 209)
     - 6.6%
     - 1,156 from ``rdata`` into ``beat_data``, 66 from the request ports into the split registers
   * - ``kt_dma_wr_flat``
     - 120 (0, 120)
     - 0.8%
     - 119 from ``w_data`` and ``w_strb`` into the write data skid buffer
   * - ``kt_ctl_flat``
     - 650 (375, 275)
     - 2.2%
     - 498 from ``desc_rsp_data`` into ``desc_words_q``, 108 from the error ports into ``err_q``
   * - ``kt_ingress_flat``
     - 18,519 (12,303, 6,216)
     - 6.4%
     - 11,311 from ``smp_rsp_data`` into ``smp0_data``, 5,414 from ``chn_rsp_data`` into ``chan0_data``

The read manager and the ingress hold more than 5% of their cells in hold buffers, and 90% of them sit between a wide read data port and the register that takes it without logic. The earliest clock arrival over both corners is that of BC (103.9 ps in the read manager, 332.9 ps in the ingress). At WC the tree reaches the registers between 193 and 201 ps and between 578 and 606 ps, so these inputs meet their registers about 90 and 245 ps later than their budgets assume, and the worst hold slack before the repair was -12.6 and -211.1 ps. ``syn/kt_dma_rd_flat.mk`` and ``syn/kt_ingress_flat.mk`` therefore count the port budgets per corner, as the scheduler does, and the table of units gives those layouts (``make pnr PNR_UNITS=<unit> JOBS=3``, 57 s and 0.5 GB for the read manager, 6.6 minutes and 4.3 GB for the ingress). The read manager then needs no hold buffer at all, and the ingress holds 4,664 (10 after the tree and 4,654 after global routing), 1.7% of its 276,900 cells. Setup at WC moved from +1,796.2 to +1,801.1 ps and from +1,370.4 to +1,323.4 ps. The read manager was laid out once more after the fix that drops a read beat arriving before or with its ID's address handshake (18,205 cells, setup +1,787.4 / +2,152.1 ps, hold +47.7 / +33.1 ps, again no hold buffer), and its row gives that layout.

Equivalence of the routed units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The equivalence check (its target is in ``tools/README.rst``) is run with ``EQ_NETLIST`` set to the routed ``6_final.v``. Every row marked "current RTL" is the layout whose netlist was checked, and each of these netlists is proved equal to its RTL with ``EQ_GOLDEN_X=dont_care``, that is wherever the RTL is defined, with the verdict ``EQUIVALENT`` (exit 0). The full claim (``EQ_GOLDEN_X=free``, the default), in which the netlist must agree whatever value an unknown of the reference holds, is not part of the sign-off. The sentences below name the layouts of this RTL that also passed it, some of them on an earlier layout with the same figures. It was not run on the Cholesky core routed on M2 to M6, the whole Cholesky engine, the packer with its skew limit, the precoder with its taps, the transform pass with its input mux, the fetch unit or the small-matrix engine. The Gram array was laid out again for its full claim with the same figures, and passes it in 5.5 minutes with its synthesis.

- ``EQ_UNIT=kt_demap_flat``, the whole demapper, with ``EQ_RESET="rst_n: 0"``. The routed unit of the current RTL passes in 91 s with its synthesis, and in 94 s with the full claim. Its reference (``make equiv-ref EQ_UNIT=kt_demap_flat``) holds one unknown value, the finding ``x MemRead``, which is not the contents of a RAM before its first write but the arm of the read of the 12-entry output FIFO (``u_demap.u_fifo``, in flops, ``kt_fifo.sv`` line 69) for read pointers 12 to 15, where the FIFO's own bound test gives zero, so it is never selected.
- ``EQ_UNIT=kt_demap_lane``, with registers starting from any state, because the lane has no reset. The routed lane of the current RTL passes in 43 s with its synthesis on its 64 output bits, and in 37 s with the full claim. Its reference holds no unknown value.
- ``EQ_UNIT=kt_ctl_flat``, with ``EQ_RESET="rst_n: 0"``, from a reset of two cycles. The routed unit of the current RTL, whose job queue starts the count of status word 0x1C, passes in 34 s with its synthesis. The layout before that change passed in 10 s on its 2,741 output bits, and an earlier layout with the same figures passed the full claim in 10 s. Its reference holds no x, z or undriven finding, because the producer index is written under one enable with a two-way data select.
- ``EQ_UNIT=kt_dma_wr_flat``, with the same reset, on its 720 output bits. The routed write manager of the current RTL, laid out again with the same figures, passes in 4 s with its synthesis, and an earlier layout with the same figures passed the full claim in 6 s. Its split registers and error details are written under one enable with a two-way data select, so its reference holds unknown constants (finding ``x Const``) only in the write data skid buffer (``u_w_skid``), at ``skid_valid`` and ``out_data``. Each is the default input of a two-way select whose result a hold multiplexer loads only when one of the same two selects is set, so it is never loaded, but the proof lets it take any value. The skid buffer was left as it is, because every unit uses it.
- ``EQ_UNIT=kt_dma_rd_flat``, with the same reset, on its 1,179 output bits. The routed read manager of the current RTL, with its port budgets per corner and the fix for beats before the address handshake, passes in 4 s with its synthesis. A layout with one budget over both corners passed the full claim in 7 s. Its reference holds unknown constants of the same form, never loaded, in the request split registers (``split_valid``, ``split_addr``, ``split_beats`` and bits 5:0 of ``split_route``) and in ``id_code`` and ``id_detail`` of each of the 16 IDs.
- ``EQ_UNIT=kt_precoder_flat``, the precoder with its two taps, with the same reset, on its 3,589 output bits and the 15,684 pins of its 234 RAM macros. The routed unit of the current RTL, with its hold margin, passes in 82 s with its synthesis. Its reference holds only the finding ``x Const``, which comes from flop arrays whose entries are written part by part under one index: the fields of ``slot_info`` and the shifts of ``slot_shift`` in ``kt_precoder`` and the two fields of ``key_queue`` in the channel tap. Every part of such an entry is written in the same cycle, so no unknown value is stored, and a copy of the sources with whole-entry writes gives a reference without the finding. The precoder without its taps passed the full claim in 110 s on the routed netlist of the current RTL, and on the earlier RTL its reference read an unknown value past the single row of the H and X slot RAMs and of the output FIFO's RAM.
- ``EQ_UNIT=kt_fetch_flat``, with the same reset, on its 3,335 output bits. The routed fetch unit passes in 4 s with its synthesis, and its layout on the RTL whose job link carries the count of status word 0x1C passes as well. Its reference holds unknown constants (finding ``x Const``) of the two-way form of the DMA managers, as the default of the selects by ``start`` and ``tile_end`` that load ``tiles_left``, ``tile_index``, ``tile_last``, ``chn_tile_addr`` and ``smp_tile_addr`` in the tile fetch, which are loaded only when one of the two is set.
- ``EQ_UNIT=kt_chol_flat EQ_BOXES=kt_chol_core``, the whole Cholesky engine with the same reset, whose five cores are boxes compared at their pins (``make equiv EQ_UNIT=kt_chol_flat EQ_BOXES=kt_chol_core EQ_NETLIST=<routed netlist> EQ_RESET="rst_n: 0" EQ_GOLDEN_X=dont_care JOBS=3``). The routed engine of the current RTL passes in 39 s and 1.7 GB with its synthesis, on 1,194 output bits and the 3,025 input pins of the five cores, and each core is proved on its own below. The reference holds the finding ``x Index`` at the response read ``core_x_data[core_of(read_unit)]`` in ``kt_chol.sv``, which selects one of the five cores with a 3-bit index, so the reference reads x at 5 to 7. ``core_of`` returns only 0 to 4, so the read cannot pass the end of the array in operation. In a copy of the RTL that selects the core's row without an index the finding was gone. The full claim has not been run on the engine.

With the reference's unknown values taken as don't care (``EQ_GOLDEN_X=dont_care``) the routed packer of the current RTL, whose start takes over the count of status word 0x1C, passes in 113 s with its synthesis on a machine shared with other runs, where its layout with the skew limit before that change had passed in 31 s (668 output bits, 4,576 pins of its 56 macros) and its layout without the limit in 27 s and in 25 s with the full claim, the routed scheduler of the current RTL in 41 s with its synthesis (3,613 output bits, 29,708 pins of its 210 macros) and in 50 s with the full claim, the routed ingress of the current RTL, with its port budgets per corner, with 11,533 compare points (1,921 output bits and 9,612 macro pins) in 62 s (87 s with its synthesis, 5.0 GB), where a layout with one budget over both corners had passed the full claim in 98 s, and the routed Cholesky core of the current RTL, routed on M2 to M6, in 2.8 minutes and 7.8 GB with its synthesis on 609 output bits and 5,760 macro pins (``make equiv EQ_UNIT=kt_chol_core EQ_NETLIST=<routed netlist> EQ_RESET="rst_n: 0" EQ_GOLDEN_X=dont_care JOBS=3``). The earlier layout of the core on M2 to M7 passed that check in 3.4 minutes and the full claim in 3.3 minutes, and the full claim has not been run on the layout on M2 to M6. The core's reference holds an unknown constant (finding ``x Const``) as the default input of the two-way select that loads ``flush`` of each context in ``kt_chol_core.sv``, which a retry sets and the end of the flight clears. The select is loaded only when one of its two conditions holds, so the constant is never loaded. The finding ``x Index`` is the fourth entry of the context view. The RTL pads ``view`` with a zero entry, so that ``view[grant_ctx]`` and ``view[adopt_ctx]`` read zero at context 3, but the reference selects among the three written entries only and reads x there. In a copy of the RTL that reads the view without an index the finding was gone. The ingress's unknown constants (``x Const``) are the defaults of two-way selects that are never loaded, in ``chan_head``, ``err.valid``, the 36 entries of ``stats`` and ``block``, ``running`` and ``step`` of the stream. Its finding ``x Index`` lies at ``chan0_tile``, ``chan0_count``, ``smp0_tile`` and ``smp0_count``, where the reference reads the three-slot arrays unpadded and gets x at slot 3, while the RTL reads their zero-padded copies there. The slot number comes from a search of slots 0 to 2 and can never be 3. The packer's 27 unknown constants (finding ``x Const``) are the defaults of two-way selects that are never loaded, in ``quad_q``, ``quad_base_q``, ``symbol_q``, ``symbol_base_q``, ``sc_q``, ``sc_word_q``, ``rb_q``, ``rb_base_q``, ``rb_left_q`` and ``group_last_q`` of the fill, ``layer_q``, ``layer_addr_q``, ``symbol_q``, ``word_q``, ``scratch_addr_q`` and ``sc_offset_q`` of the drain, ``sc_q``, ``entry_q``, ``totals_q``, ``addr_q``, ``scale_run_q`` and ``scale_layer_q`` of the statistics writer, ``skid_valid`` and ``out_data`` of the fill's and the statistics writer's skid buffers, and ``req_q_valid``. On the earlier RTL, whose gather banks could be read past their end, the packer's proof with the full claim ran with ``EQ_BUDGET=3000`` and took 4,663 s of processor time at a load average of about 20, with no relation found between its registers and 382 registers of the reference without a partner. The scheduler's reference on the current RTL (``make equiv-ref EQ_UNIT=kt_bp_sched_flat``) holds no x, z or undriven finding, and its ``out/ref.v`` has no unknown constant and no shift-read that can pass the end of its word. The routed Gram array of the current RTL at 64 lanes passes with ``EQ_GOLDEN_X=dont_care`` in 243 s and with the full claim in 329 s (1,155 output bits, 2,880 pins of its 20 macros). Its reference (``make equiv-ref EQ_UNIT=kt_gram_flat``, which takes ``Lanes=64``) holds ``x Const`` as the default input of the two-way selects of ``kind`` (``kt_gram.sv`` line 121) and ``u_rows.position`` (``kt_gram_rows.sv`` lines 159 to 169), whose enables are set only with one of the two selects or with a reset or start that overrides them, ``x MemRead`` in the read of the six-entry row queue (``u_rows.u_queue``) at read pointers 6 and 7, and ``x Index`` in the reads of ``y_store`` past its 12 symbols in each of the 64 lanes (``kt_gram_array.sv`` line 147), where the bound tests of ``kt_fifo.sv`` line 69 and ``kt_gram_array.sv`` line 146 give zero, so none of its unknown values is ever loaded. The routed transform pass of the current RTL, with its IDFT, the demapper input mux and no black boxes beyond its 283 RAM macros, passes in the same way in 201 s with its synthesis (453 output bits, 21,678 macro pins). Without the mux it also passed the full claim, in 205 s. Its reference holds unknown constants (finding ``x Const``) only as the defaults of selects that are loaded when one of their conditions holds, in the scratch reader (``req_state``, ``req_symbol``, ``row_addr``, ``chunk_addr``, ``beats_left``, ``point``, ``word`` and ``rd_active``) and in the pass control (``active``), and the finding ``x Index`` marks the collector's read of ``sums[{tap_group, k}]``, whose four-bit index cannot pass the 16 entries. Each of these runs names the unit in ``EQ_UNIT`` with ``EQ_RESET="rst_n: 0"``.

The reference of the small-matrix engine (``make equiv-ref EQ_UNIT=kt_sme_flat``, 0.5 s and 114 MB) holds ``x Const`` only as the default input of the selects of 11 control registers that the case on the state writes in some of its arms alone (``pass_row`` and ``wait_count`` at ``kt_sme_step_load.sv`` line 394, ``term``, ``pass_row``, ``pass_wait``, ``comp_layers``, ``comp_terms`` and ``group`` at ``kt_sme_step_seq.sv`` line 134, and ``feed``, ``stored`` and ``norm_issued`` at ``kt_sme_step_init.sv`` line 569), whose enables are set only in those arms, and its ``x Index`` has no unknown value behind it, because it comes from the reads of ``param_x_shift``, ``param_mu``, ``param_scale`` and ``param_shift`` (``kt_sme.sv`` lines 426 and 512 to 514), which the reference builds as shifts over the rows that each index can reach, and none of these shifts can pass the end of its word.

For these four units every unknown constant of ``out/ref.v`` was followed through its cells to the register or port it feeds and to the RTL line that makes it, and every shift-read of the file was checked against the width of its index. None of these unknown values is storage before its first write or a register without reset, and none is ever loaded into a register or seen at an output.

The routed small-matrix engine of the current RTL, laid out with the hold margin of 45 ps, passes with ``EQ_GOLDEN_X=dont_care`` (``make equiv EQ_UNIT=kt_sme_flat EQ_NETLIST=<routed netlist> EQ_RESET="rst_n: 0" EQ_GOLDEN_X=dont_care EQ_BUDGET=5400 JOBS=4``) in 57 minutes with its synthesis, about 50 of them in the search, and 14.2 GB at its peak, on six cores shared with a CI run. The layout before the engine's two-side discard passed the same check in 48 minutes with its synthesis, on 1,382 output bits and the 5,830 pins of its 55 macros. It has not been run with the full claim.

Netlist of the top
~~~~~~~~~~~~~~~~~~

``make netlist`` synthesizes the default build with the Gram array at 64 lanes, the smallest that it accepts, with every module kept with its own ports. On this RTL it gives 4,625,282 cells and 838,280 registers (5.9 minutes and 4.8 GB with ``JOBS=3``, on a machine shared with a layout and a CI run). Its estimate misses 3,125 ps by 91 ps, and no path across a module border is timed in that build. ``make netlist-xstart`` starts that netlist from unknown state, and every control output is known through reset and the 80 cycles checked (24 s, 6.9 GB). ``make netlist-test`` runs ``top_smoke`` at seed 1 on it and passes at cycle 1,169, with every byte that the model claims in memory correct and no stray byte (70 s, 7.3 GB). On the RTL of release 1.0 before the read manager's fix the build gave 4,624,438 cells in 2.7 minutes and 4.6 GB with ``JOBS=2``, and both runs passed on it as well. On the earlier RTL the same build took 16.8 minutes and 5.2 GB for 4,833,789 cells, and both runs passed as well. Most of the memory of the flat build goes into the Gram array's operand banks, which synthesis builds as memories. Built as plain registers, the Gram array alone took 1.8 GB where it had run out of 2.5 GB, but a flat top in that form has not been built.

Testbench notes
---------------

Every test runs in the four-state simulator by default and under Verilator with ``SIM=verilator``. The case tests (``top_corners``, ``top_accuracy``, ``top_accuracy_modes``, ``top_bound``, ``top_boundary_step``, ``top_review_modes``, ``top_llr_order``, ``top_dfts_faded`` and ``top_precoder_conjugate``) take their inputs from ``dv/py/kt_case.py`` with the fixed seed of each case, so ``SEED`` changes only the memory timing and the random start state of these runs, not their data.

The Verilator release in use (5.052) keeps the first of two nonblocking writes to one variable that a suspended process makes in one time step, where the language keeps the last. A testbench driver must therefore write each signal at most once per time step. The task-based drivers of the unit and top-level testbenches were searched by a script for a write after the last wait of a task, and the callers of the seven tasks it found were read.

Verilator compiles every process of the top-level testbench into one C++ coroutine, with the tasks and functions that it calls inlined. The core and job-path tests therefore run in a process each, and the DFT-s-OFDM and precoder tests in one process per group, so the largest coroutine (``top_irq_race``) has about 70,000 lines and the largest generated file, the coverage set-up of the design, is 7.9 MB. The files of the test processes compile without optimization (``dv/tb/kt_tb_opt.mk``), which saves about 5 CPU minutes. With coverage on and ``JOBS=2`` the build took 15.4 minutes, 23.7 CPU minutes, on a loaded machine (``make top-tb SIM=verilator JOBS=2`` with the Verilator flags of ``make coverage``). Without coverage it took 7.5 minutes, 11.7 CPU minutes (``make test-top_smoke SIM=verilator JOBS=2``, which builds the testbench and runs the smoke test). The 32 tests of that build took 684 s in all, against 649 s with the test processes at ``-Os``, and ``top_random`` alone took 7% more CPU time.

Faults are placed as follows:

- ``top_precoder_abort`` places the abort of its two SLVERR kinds from the ports. The failing burst is released only once the write port has stopped and every channel beat of the job's earlier RBs has arrived, and the test fails when those conditions are not met.
- ``top_stray_beat`` sends beats on IDs with no burst outstanding on both read ports and checks that they are dropped.
- Resets in the transform pass fall at three points: a few hundred cycles after the first scratch read (``top_dfts_reset``), while the fence waits on held scratch write responses, and while the last LLR row of the pass is written (``top_dfts_reset_points``).

Coverage
~~~~~~~~

``make coverage`` in the clean-clone ``.ci/run`` took 1,888 s of wall time and 7,009 s of CPU, with the design's files of the optimized Verilator builds compiled at -O1. Each exclusion of ``dv/coverage/exclusions.txt`` names the text of its first line, and of its last line for a range, and ``make coverage`` fails when the source no longer reads so there. Some cover points are reached only in unit tests:

- ``c_beat_stalled`` of the transform pass is hit by ``make coverage COV_TESTS="dfts_pass prec_tap"``, and ``top_dfts_backpressure`` reaches it at the top level (55,878 cycles in the coverage build of the top-level testbench, run alone at seed 1).
- ``prec_tap`` hits ``c_buffer_full``, ``c_link_held_by_tap`` and ``c_drop_behind_inverse`` of the channel tap, with every line and branch of the tap. The first two cannot be reached from the ports, because a channel stays in the tap buffer only while its subcarrier is between the two taps, where no more than seven channels (224 beats) wait at 64 antennas.
- ``c_fifo_full`` of the precoder's output buffer is reached by the group ``backlog`` of ``precoder``, whose output is held back for 500 of every 600 cycles.
- ``c_w_before_aw`` is reached in ``dma_wr``, in a phase where the memory takes W beats before their address and withholds ``AWREADY`` on most cycles.

The reciprocal's clamp never acts on a normalized input, so it carries the assertion ``a_output_not_clamped`` rather than a cover point. The largest result is 2^18 - 4, at an input of 2^17, and ``common_recip`` drives every normalized input.

Mutants
~~~~~~~

``make mutants`` (``MUTANT_JOBS=4``, in ``.ci/run`` beside the other steps) applies the deliberate test bugs of ``dv/mutants/mutants.tsv`` to copies of the tree and took 1,287 s with the proofs. Rows ``m41`` to ``m78`` were drawn by ``dv/mutants/draw.py`` before any run. After the mutants it runs the proofs of ``dv/mutants/equiv.tsv`` (alone as ``make mutants-equiv``, the longest 384 s for ``m20``), which use the equivalence passes of Yosys on the changed module, flattened with everything below it. Cells of the design and the mutant with the same inputs are merged before SAT is run, so only the logic behind the changed line is proved, and RAMs are merged as whole cells. Each proof shows that the paired signals of the design and the mutant, once equal for two cycles, stay equal, and it takes their equality after reset as given. ``m32``, which ``precoder`` kills, is a control whose proof must fail, and it fails at 4 of 5,095 points.

Seven kills rest on checker assertions alone and not on output data:

- ``m01`` (``a_sum_token_issued`` in ``gram``), because a token left in the array's pipeline from its random start state leaves without having been issued
- ``m44`` (``a_test_for_busy_buffer``), ``m45`` (``a_norm_sum_from_group``) and ``m47`` (``a_pass_write_from_read``), whose spurious valid right after reset is overwritten before any request uses it
- ``m26`` (``a_chan_read_in_tile`` in ``ingress``), because the extra read is for a layer pair past the tile and fills layers that the output sets to zero
- ``m35`` (``a_write_has_source`` in the store checker), because the stray store writes seen in ``sched`` rewrite the same row
- ``m39`` (``a_core_choice``), because the reversed rotation still serves every request

``m03`` is killed by ``chol_fourstate``, which runs the ``chol_small`` configuration in the four-state simulator from reset alone. Its select reaches one bit past the context number and reads an unknown bit, which the random two-state start of the other Cholesky tests reads as zero.
