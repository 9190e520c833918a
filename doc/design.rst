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
     - job starts in ring order. The packer sees every job, tile fetch only jobs with data. A job reaches the packer no later than tile fetch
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
     - read latency one cycle, no reset of the storage. Up to 4,096 bits in flops, above that ASAP7 fakeram7 tiles under ``KT_RAM_MACROS``, of the macro that tiles the array in the least area with its halo (``kt_ram_pkg::best_macro`` on the wrapper's macro table)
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

Cholesky engine
~~~~~~~~~~~~~~~

The Cholesky engine has five cores of 16 complex MAC lanes. Each core interleaves three matrices and a spare input buffer, runs the factorization and substitution chains side by side, and hands finished inverses to a four-entry completion queue, so inverses leave in completion order. Up to 20 matrices are in the engine, and the scheduler's 16 inverse-store entries bound that further.

A MAC lane takes six cycles from its operands to the finished sum. Each 26 x 26 product is formed from four 13 x 13 products of the halves of its operands, and each of the four complex partial products has its own copy of both operand registers. The low-by-low and high-by-high products do not overlap, so the next stage joins them and adds the two cross products to them. The step's sum is kept in carry-save form (sum and carry words) so that no carry chain sits in the accumulation loop, and two half-width adder stages resolve it.

A chained step starts ``MacLatency`` plus one plus the tail latency after its predecessor. The factorization tail takes 11 cycles and the substitution tail 3, so consecutive columns of L start 18 cycles apart and consecutive rows of M 10 cycles apart. Both tails split both operands of their wide products in two, so that no product is wider than 17 x 9 bits (factorization) or 16 x 12 bits (substitution). Two of the four products and the rounding bias do not overlap, so one row of full adders reduces the sum to two words. These words are added as a low and a high part, and the high part is formed for both values of the carry between them. The last stage selects the high part and tests the range. The reciprocal square root goes to every lane, so the factorization tail first copies it into a register per lane and component, in a stage of its own. The pivot test and the normalization share the tail's first stage, which keeps the tail at 11 cycles. For the same reason the MAC's output stage keeps four copies of r 2^k per lane beside the step's tag, one for each multiplier pair of the substitution tail (component and half of the sum).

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

Packer
~~~~~~

Two gather banks of four lane RAMs (1,152 x 64 bits each, 36 KB per bank) hold one layer-RE per word, with layer l of subcarrier k in lane RAM (k + l) mod 4. A bank gathers G = floor(32 / U) RBs, independent of modulation. Each (layer, symbol) run of a gather is one write request with exact strobes, and each 64-byte line of the fault map is one request. Only the oldest unfinished job issues requests, so every completion belongs to it.

The descriptor check refuses a layer count outside 1 to 16, but the packer's own ports can still carry one, and the packer then gathers min(U, 16) layers. A context of 17 to 31 layers still sends ceil(U / 4) beats per subcarrier and symbol. The fill side takes them all, drops the lanes of layers 16 and up and hands on groups of 16 layers, and the status record gives the SINR sums of layers 0 to 15. A context of 0 layers has no LLR beats and no group, and its fault map and status record are written as for any other job, with no SINR sums. Every group therefore holds 1 to 16 layers and fits the 1,152 words of a lane RAM.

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

Synthesis at the slow ASAP7 corner puts the buffers in RAM macros. The netlist is timed with ideal clocks and wires and without the buffers that layout adds. Hold is not timed at this step, and layout has not been run.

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
     - +140.4 ps, lane accumulator
     - +2,010 ps
     - met, 100 ps to spare
     - 80,337
     - ``make synth TOP=kt_idft_stage RTL_F=rtl/idft/kt_idft_stage_unit.f PARAMS=STAGE=0``, then ``make synth-paths TOP=kt_idft_stage``
   * - Stage 1
     - +117.5 ps, lane accumulator into hold
     - +2,047 ps
     - met, 11 ps to spare
     - 80,601
     - ``make synth TOP=kt_idft_stage RTL_F=rtl/idft/kt_idft_stage_unit.f PARAMS=STAGE=1``, then ``make synth-paths TOP=kt_idft_stage``
   * - Stage 2
     - +185.7 ps, lane partial product
     - +2,081 ps
     - met, 50 ps to spare
     - 80,667
     - ``make synth TOP=kt_idft_stage RTL_F=rtl/idft/kt_idft_stage_unit.f PARAMS=STAGE=2``, then ``make synth-paths TOP=kt_idft_stage``
   * - Stage 3
     - +102.6 ps, lane partial product
     - +1,957 ps
     - met, 83 ps to spare
     - 57,122
     - ``make synth TOP=kt_idft_stage RTL_F=rtl/idft/kt_idft_stage_unit.f PARAMS=STAGE=3``, then ``make synth-paths TOP=kt_idft_stage``
   * - Output buffer
     - +58.9 ps, normalization product
     - +2,408 ps
     - met, 296 ps to spare
     - 5,554
     - ``make synth TOP=kt_idft_out RTL_F=rtl/idft/kt_idft_out_unit.f``, then ``make synth-paths TOP=kt_idft_out``

The two slack columns come from ``synth-paths``, because the worst slack in the summary of a unit alone is that of its input ports. The synthesis estimate is the one of ``synth`` and includes those ports. The equivalence check of the netlist against the RTL has not been run with 23-bit values. With 21-bit values it ended inconclusive after 41 minutes (``EQ_UNIT=kt_idft EQ_F=rtl/idft/kt_idft_unit.f EQ_RESET='rst_n: 0'`` on the equivalence target of ``tools/tools.mk``).

The test draws its inputs and bit-true expected outputs with ``dv/unit/idft/idft_cases.py`` into the build folder at test time. The bit-true model ``dv/unit/idft/idft_model.py`` is written from ``doc/arithmetic.rst``. Each of the 53 lengths runs once with Gaussian, noisy 16QAM, full-scale random, constant, impulse or zero input, followed by random lengths with 30% of the input and output cycles stalled.

The IDFT of the C++ model in ``dv/model`` is written separately from the same text. Through ``dv/unit/idft/idft_compare.cpp`` the test requires it to match the Python model on every drawn transform and the design on every output of both builds. The same program writes cases of its own, with expected outputs from the C++ model, in which every length gathers into one output, once below saturation (a single point at 30,000) and twice far above it (full-scale corners in phase, and a full-scale constant). Every length also takes one input that gathers its energy into the partial sums of stage 1, 2 or 3 (a full-scale tone on one butterfly group, low noise elsewhere), and M = 3,072 and 2,700 take one more at stage 3. A third simulation runs them.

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

Synthesis of the unit on its own behind its flat-port wrapper at the slow ASAP7 corner (``make synth TOP=precoder_lint_top RTL_F=dv/unit/precoder/precoder_unit_top.f``) gives 149,568 cells, 20,178 of them registers, and 31,351 um^2, with the slot RAMs in 154 RAM macros and the output FIFO in 12 register files. The netlist before placement meets the 3,125 ps clock with 61.5 ps to spare, on a path of the output rounding. The synthesis tool's estimate with wires, clock tree and buffers meets it with 10 ps to spare. Layout has not been run. The elaboration check of the unit alone (``make elab-precoder ELAB_F_precoder=dv/unit/precoder/precoder_unit_top.f TOP=precoder_lint_top``) passes without a warning.

The test draws its inputs with ``dv/unit/precoder/precoder_cases.py`` into the build folder. For each RB it draws a channel of one kind, runs the ingress, Gram and layer-scaling steps of ``doc/arithmetic.rst`` and takes X as the correctly rounded double-precision inverse of A' (of A' plus the loading for a loaded RB). X is therefore a valid inverse in the Cholesky engine's format, but not that engine's bit-true output. One group of 12 RBs takes X instead from the Gram array and Cholesky engine of the C++ model, which loads both of its RBs with identical users. The kinds are:

- Gaussian channels at 0 to 30 dB SNR, and layers spread over up to 40 dB,
- channels near full scale, channels of a few LSB, a zero column and a clipped value,
- a loaded inverse at zero noise, two identical users (loaded), and a failed inverse (X = 0),
- arbitrary inputs anywhere in their formats, which reach both shift limits and every saturation and are held bit-exact only.

Expected blocks come from ``dv/unit/precoder/precoder_model.py``, written from ``doc/arithmetic.rst``. The C++ model in ``dv/model`` is written separately from the same text, and ``dv/unit/precoder/precoder_compare.cpp`` requires it to give the same blocks as the Python model before the design runs, and the same blocks as the design on the first run of every group afterwards. One group stalls 30% of the cycles of both links and of the output. One job is aborted 400 cycles into its six RBs, and the test requires that the unit goes idle, that at most 8 of its lines leave after the abort, and that the next group is bit-exact. A reset 1,500 cycles into a group of (64, 16) RBs is followed by a new group from the first cycle after it, and every register of the unit starts from a random value.

