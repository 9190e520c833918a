Known issues
============

Every open item of the block stands here, one line and a reason each. Tests listed here still run in every ``make test`` and are counted as failed, but do not fail the run.

Failing tests
-------------

- Test ``model_idft_saturation`` fails: the IDFT misses the error bound of ``doc/arithmetic.rst`` on full-scale inputs whose corners add up in phase at one output. That output saturates at about 1.27 x 32,767 sqrt(M), every buffer then rounds at a step set by this peak, and the error of the other outputs reaches up to 2.2 times the RMS limit and 2.5 times the peak limit at 23 of the 53 lengths. The design gives the same outputs as the C++ model on such inputs (``make test-idft``), so the bound as written does not hold for every input, and the specification has yet to restrict it or change the stages.
- Test ``top_promotion_rate`` fails: a 24-RB job at 64 antennas and 8 layers with every step promoted takes 12,762 cycles against 12,284 in exact mode (3.9% more), and the test allows 1% more. A promoted subcarrier needs 34 window words at 8 layers (14 for the feed, 10 each for the step and the Cholesky request) against 24 in exact mode, and the step engine adds about 90 cycles ahead of every promoted Cholesky request. On the full carrier full promotion costs 0.4% (``make perf``: 122,053 cycles against 121,525 in exact mode), so the loss is at the start and end of a short job.

Missing features
----------------

No feature of the specification is missing from the default build. Every unit, the IDFT with its transform pass and the precoder export included, runs at the top level, and ``.ci/run`` runs the formal proofs with the other checks. ``make coverage`` stays outside ``.ci/run``, because it fails on the merged design (below).

Targets not met or not measured
-------------------------------

- A 270-RB adaptive job at 64 antennas and 8 layers takes 175,433 cycles with one DFT-s-OFDM layer and 214,749 with two (``make perf``, design figures), against 119,969 per CP-OFDM slot of 273 RBs. The second layer adds 39,316 cycles, about one point per cycle, but the first adds about 56,000. The other 17,000 are close to the fill of the IDFT's four stage buffers and its output buffer (5 x 3,240 cycles), which is a reading of the figures and has not been measured.
- Adaptive mode with every step promoted is to run no slower than exact mode. It takes 0.4% longer on the full carrier (``make perf``) and 3.9% longer on 24 RBs (``top_promotion_rate``, listed above).
- The full-size design meets 3,125 ps at the slow corner by the synthesis estimate with 3 ps to spare (``make synth``), which is less than the spread of the estimate between runs. Six units miss the clock on the unbuffered netlist. The section below gives the figures per unit.
- Layout (``make pnr``) has not been run on any unit, and hold is not timed at synthesis. Equivalence of routed netlists and the synthesized-netlist simulation from X are therefore not run either.

Coverage and mutants
--------------------

``make -j2 coverage JOBS=2`` on the merged design measured 98.8% of the RTL's lines (6,485 of 6,561) and 98.4% of its branches (2,072 of 2,106), above the 90% asked for, and hit 143 of the 147 cover points of the checkers, so the target fails. It took 46.5 minutes (78.6 CPU minutes) on this machine while other jobs kept it loaded. The three testbench builds of the top level were done after 24.5 minutes, with 18.5 of them for ``kt_tb_top``, and the unit tests, each with a Verilator build of its own, took most of the rest. That run was made before the files of the test processes were compiled without optimization and before each group of top-level tests waited for its own build only, and no whole run has been made since. Coverage therefore stays outside ``.ci/run``, where it would fail every run. What fails:

- The unit test ``dfts_pass`` fails under Verilator: from cycle 94 on, rho_bar of layers 1 to 3 and the LLR scale of the transform beats differ from the testbench's values. The same test passes in the four-state simulator of ``make test``, but its comparisons with ``!=`` let an unknown value pass, so that pass does not show the values are right. Every top-level DFT-s-OFDM test passes bit-exact against the model in both simulators. The cause has not been found.
- Cover point ``c_beat_stalled`` of the transform pass checker is missed in that run, because only the failing ``dfts_pass`` stalls the pass's output.
- Cover points ``c_buffer_full``, ``c_link_held_by_tap`` and ``c_drop_behind_inverse`` of the precoder's channel tap are missed. The tap's 256-beat buffer peaks at 192 beats in the tests, and no test aborts a job while the precoder still waits for the channel of an earlier RB of the job. A test that stalls the precoder long enough to fill the buffer is not written.

``make formal`` passes its 15 tasks on the merged design and runs in ``.ci/run``.

Each exclusion of ``dv/coverage/exclusions.txt`` names the text of its first line, and of its last line for a range, and ``make coverage`` fails when the source no longer reads so there.

Three cover points were missed in the previous run, and each is now dealt with:

- ``c_w_before_aw`` is reached in ``dma_wr``, in a phase where the memory takes W beats before their address and withholds ``AWREADY`` on most cycles. The packer always offers its request first, so no top-level test reaches it.
- ``c_fifo_full`` of the precoder's output buffer is reached by the group ``backlog`` of ``precoder``, whose output is held back for 500 of every 600 cycles.
- ``c_saturated_output`` of the reciprocal is now the assertion ``a_output_not_clamped``, because the clamp never acts on a normalized input. The largest result is 2^18 - 4, at an input of 2^17, and ``common_recip`` drives every normalized input.

``make mutants`` (MUTANT_JOBS=2) applied the 38 deliberate test bugs of ``dv/mutants/mutants.tsv`` and killed 34, in about 4 minutes. Of the four survivors, one is proved equivalent, two are waived as equivalent by reasoning and one is open. After the mutants, ``make mutants`` runs the proofs of ``dv/mutants/equiv.tsv`` (alone as ``make mutants-equiv``), which use the equivalence passes of Yosys on the changed module, flattened with everything below it. They include ``m32``, which ``precoder`` kills, as a control whose proof must fail, and it fails at 4 of 8,825 points.

- Mutant ``m34`` is proved equivalent: it widens the cast of the layer count from 6 to 7 bits in an unsigned comparison with a 6-bit index, and zero extension gives the same result at either width. ``make mutants-equiv`` proves ``kt_precoder_out`` with the mutant equal to the design.
- Mutant ``m23`` is waived: it widens the lane array of the demapper's FIFO word from four lanes to six. The two added lanes are never written or read, because the four lanes in use keep their bit positions and the output takes them alone. The wider word moves ``kt_fifo`` from flops to its RAM path, and ``make formal`` proves the same count, ready, valid and word order at the ports of both paths (``fifo:flops``, ``fifo:ram``). The equivalence is shown by reasoning, because the two FIFO paths do not match register for register and the equivalence passes cannot pair them.
- Mutant ``m30`` is waived: the wrong reset value of the packer's request-shown flag lasts into the first cycle after reset only. In that cycle the request register is empty by its own reset, and the flag only keeps a held request up, so ``wr.req_valid`` is unchanged, and from the next edge on the flag follows the same logic as in the design. The equivalence is shown by reasoning. The equivalence passes were stopped on ``kt_pack`` after 12 minutes at 13 GB, because the front end flattens the packer's line buffers, which gave more than 600,000 equivalence points.
- Mutant ``m20`` survives: the changed comparison differs only at a pivot of exactly 16 bits, where both forms give a shift of zero, so the mutant is equivalent by reasoning. It is listed as open, because two waivers are allowed and ``m23`` and ``m30`` take them. The equivalence passes gave no answer on ``kt_chol_factor`` within 20 minutes, because each bit of the partial products needs its own proof through a multiplier, so the row was taken out of ``dv/mutants/equiv.tsv``.

Three survivors of the previous run are now killed. ``m01`` fails ``a_sum_token_issued`` in ``gram``, because a token left in the array's pipeline from its random start state leaves without having been issued. ``m03`` fails ``chol_fourstate``, which runs the ``chol_small`` configuration in the four-state simulator from reset alone. Its select reaches one bit past the context number and reads an unknown bit, which the random two-state start of the other Cholesky tests reads as zero. ``m26`` fails ``a_chan_read_in_tile`` in ``ingress``, because its extra read is for a layer pair past the tile.

Rows ``m17`` and ``m22`` have left the table, because the Cholesky MAC lines that they changed were rewritten when the multiplier was split into three slices and the accumulation became carry-save. Rows ``m05``, ``m08`` and ``m15`` follow their lines into ``kt_sched_feed.sv``, where the split of the scheduler renamed the signals and kept the logic, and row ``m24`` follows its line into ``kt_dma_port_timeout``, so it plants its fault in the read and the write manager at once while only ``dma_rd`` runs against it. Five kills rest on checker assertions alone and not on output data: ``m01`` (``a_sum_token_issued``), ``m02`` (``a_occupancy_exact``, reached only when a job is aborted while beats are in the SME lanes), ``m26`` (``a_chan_read_in_tile``, because the extra read fills layers that the output sets to zero), ``m35`` (``a_write_has_source`` in the store checker, because the stray store writes seen in ``sched`` rewrite the same row) and ``m39`` (``a_core_choice``, because the reversed rotation still serves every request).

Setup slack of the synthesized netlist
--------------------------------------

``make synth`` on the full-size default build (4.48 million cells) meets 3,125 ps at the slow corner with 3 ps to spare by the synthesis estimate, which counts the buffers that layout adds. The latest path of that estimate runs from the ALPHA register of the step engine's intake into the product of an initializer entry (``u_sme_step.u_load.u_init``), an 18 x 18 multiplier behind the selection of its operands. The margin is smaller than the spread of the estimate between runs, which was some 20 ps on the step engine alone, so another build can miss by a few picoseconds. Timed on the netlist itself with ideal clocks and unbuffered nets, six units miss the clock. The other units and the ports meet it with 325 ps or more.

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack
     - Worst path and cause
   * - ``u_chol``
     - -393.5 ps
     - A slice product of the substitution tail, whose final adder synthesis builds as a ripple chain.
   * - ``u_sme``
     - -164.9 ps
     - Not reported by the full-design run, which lists its ten worst paths only, all in ``u_chol``. Alone the unit has -8.0 ps (below).
   * - ``u_sme_step``
     - -128.7 ps
     - Not reported by the full-design run. Alone the unit has -378.8 ps in the pass that writes Z (below).
   * - ``u_gram``
     - -104.6 ps
     - Not reported by the full-design run.
   * - ``u_bp_sched``
     - -99.0 ps
     - Not reported by the full-design run. Alone the unit meets the clock.
   * - ``u_demap``
     - -51.7 ps
     - Not reported by the full-design run. A lane alone has 169 ps.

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
     - +168.0 ps
     - +118 ps
     - Products of the array lanes.
   * - Small-matrix engine, ``make synth TOP=kt_sme_flat RTL_F=syn/kt_sme_flat.f``
     - -8.0 ps
     - +90 ps
     - Products of an equalization lane, from the X row read of the matrix buffer.
   * - Step engine, ``make synth TOP=kt_sme_step_flat RTL_F=syn/kt_sme_step_flat.f``
     - -378.8 ps
     - +4 ps
     - Second stage of the pass that writes Z in approximate mode: the rounding shift of c_i, driven by a shift amount register with 44 loads, and an incrementer that synthesis builds as a ripple chain.
   * - Cholesky core, ``make synth TOP=kt_chol_core RTL_F=syn/kt_chol_core.f PARAMS=Contexts=3``
     - -293.5 ps
     - +6 ps
     - A slice product of the substitution tail, whose final adder synthesis builds as a ripple chain. The copy of r 2^k that feeds it drives 13 loads.
   * - Demapper lane, ``make synth TOP=kt_demap_lane RTL_F=syn/kt_demap_lane.f``
     - +169.0 ps
     - +314 ps
     - The input port budget of the unit run. The partial products have 233 ps.

The estimate, not the netlist figure, decides how synthesis builds a path. Wherever its estimate still meets the clock it builds the smallest adder, a ripple chain, so the netlist figures of the step engine and the Cholesky core are set by chains that the estimate accepts, and they move by 100 ps or more from run to run. Two changes went into the pass of Z in the step engine, a second stage and a copy of each shift amount per component, and its best netlist figure over the unit runs is -376.0 ps. One change went into the substitution tail of the Cholesky core, the copies of r 2^k. A unit run with one shared r 2^k register gave -73.3 ps there, limited by the fan-out rather than by the adder. The full-design run was made before the IDFT, the transform pass, the precoder export and its taps joined ``kt_mud.f``, and the full design has not been synthesized with them. The IDFT, the transform pass and the precoder export were synthesized alone (see below), and the precoder taps not at all.

Weaknesses
----------

- Approximate mode at 64 antennas and 8 layers stays near -20 dB with K = 1, because ||R||_F^2 of both initializers is near one on independent channels there, and several subcarriers are promoted (``approximate_report`` in ``top_accuracy_modes``).
- The error bound of a passing step is tight. Over 600 random steps of ``model_selftest`` the worst equalized vector reaches 0.991 of the bound, and 0.995 on the design in ``top_modes`` (seed 22, up to 24 RBs), so a design that rounds one step differently can exceed it. The bound monitor of the top-level testbench checks every stepped subcarrier, and ``model_selftest`` checks the bound on the model.
- The bound monitor takes the stepped decision and b of each subcarrier from the model. A step that the design passes and the model fails is therefore caught by the bit-exact comparison and the robustness share, not by the monitor.
- A ``FAILED`` base cannot be produced from the ports (see the design review), so steps from a zero base are checked in ``model_selftest`` and the unit tests only.
- The robustness share of target 3 takes a step as over the bound from a double-precision base inverse, while the design steps from an 18-bit one. Steps within that rounding of tau can go either way, which the 99% share allows.
- In ``adaptive_accuracy`` at 3% delay spread every non-base step exceeds tau = 2^-5 in the float model as well, so the -30 dB figure there rests on promotion. The jobs at 1% delay spread carry steps that pass.
- ``make perf`` draws channels with taps up to 40 samples of a 4096-point symbol (1%), so target 1 is measured at the promotion load of that delay spread, 566 and 535 of the 3,003 steps of a slot. A single full-carrier job with every step promoted takes 122,053 cycles, but two such slots back to back have not been run. ``top_promotion_rate`` compares full promotion with exact mode within 1%, because the two runs see different channel data.
- The step engine has 64 complex MACs of its own (four lanes of 16), so the small-matrix engine has 128 against the architecture's 64. Sharing the equalization lanes would leave 9 cycles of every 33 at (64, 8) for about 800 MACs of a step.
- The step engine keeps R', W, two P buffers and two slots of A' and Z in flops, about 113 kbit.
- At 16 layers adaptive mode is bound by the step engine: 99.4 cycles per request at (64, 16) against the Gram array's 82 (``make test-sme_step``). Approximate mode with K = 3 takes 82.2 cycles per request at (64, 8), because each Neumann term waits for the renormalization of the previous one.
- The quantization term q of the error bound is set in ``doc/arithmetic.rst`` and has not been derived in full. Because R' is rounded in the layer scaling, its rounding error is weighted by 2^(e_j - e_i) in the true residual, so a large power spread between layers can exceed q.
- The Cholesky engine has 80 complex MACs (five cores of 16 lanes) against the architecture's 32 to 48, and 660 kbit of context storage.
- The scheduler's window takes 534 kbit and its inverse store 147 kbit, against the architecture's 380 and 80, because the upper triangle is not packed.
- The small-matrix engine needs 12 ceil(U/4) output cycles per subcarrier, so four layer-REs per cycle hold only when U is a multiple of 4.
- Ingress holds 1.5 tiles in flight at 64 antennas and 16 layers, against three at 8 layers.
- The elaboration check warns of about 40 reads past the end of arrays whose depth is not a power of two (FIFO, RAM wrappers, Gram array, ingress). By construction the index never gets there, but the netlist's value for such a read is undefined.
- A read or write port whose ARREADY or AWREADY never comes while IDs are still free times its bursts out one by one, and only raises the fatal event once all 16 IDs are held.
- Each DMA manager issues at most one burst address every two cycles, so a stream of one-beat bursts would be capped at half a beat per cycle.
- ``syn/reset_budget.tcl``, which times ``rst_n`` from clock tree synthesis on, has not been sourced by a ``make pnr`` run.
- Not covered by a top-level test yet: a beat for a tile that was not requested (``SEQUENCE_ERROR`` detail 3), a port made unusable by 16 timed-out IDs, an ``ERRLOG_POP`` in the cycle of a new entry, and error log entries from several units in one cycle. The unit tests ``ingress`` (a beat for a tile not requested) and ``dma_rd`` (16 timed-out IDs) and the proof ``regs_prove`` (a pop meeting a new entry) cover the first three in their units. No test arranges entries from several units in one cycle.
- The specification gives no failing address for ``SEQUENCE_ERROR``. The block reports the burst's start address, and the tests accept that address or zero.
- The specification does not say which code, detail and address the error log entry of a failed status write holds, or whether such a record counts for ``DONE`` and ``JOBS_DONE``. The block logs ``WRITE_ERROR`` with detail 1 (SLVERR) or 3 (timeout) and the status address, and sets neither ``DONE`` nor ``JOBS_DONE``. ``top_status_fail`` checks the job ID, one entry, ``FATAL``, ``ERRLOG``, the halt and the resume, and accepts either answer on the open points.
- ``top_irq_race`` finds the edge that sets ``DONE`` from the first cycle in which ``irq`` is high, because the specification has ``irq`` follow ``IRQ_STATUS``. A registered ``irq`` would shift the test's W1C write by one edge.
- ``top_rlast`` turns off the RLAST assertion of the read-port checkers for its whole run, because the memory model breaks RLAST on purpose. The count of planted faults that reached the port is checked instead.
- The top-level testbench matches write bursts to jobs at the address handshake, so write data that arrives before its address is not attributed, and "status after all write responses" is checked at the status address only.
- The IDFT keeps a ping-pong pair of 3,240 x 36-bit banks in each of its four stages and in its output buffer, 1.17 Mbit in all against the 210 kbit of the architecture, because every stage reads a whole transform in its own order. A smaller unit would run the stages one after another, in place, on one frame buffer while the other buffer drains the previous transform and fills with the next one. Nothing of this is built. It would take:

  - Two buffers of 3,240 x 36 bits, 233 kbit. The architecture's 210 kbit assumes 16-bit I and Q, which the 18-bit mantissas of ``doc/arithmetic.rst`` do not allow.
  - Four points per cycle in each pass, because the up to four passes of a transform must end within the 3,240 cycles of one fill. Each buffer then needs banks that serve four reads and four writes per cycle, for example eight single-port banks with an address map free of conflicts for every radix from 2 to 10, and the engine needs four serial butterflies and four twiddle generators (about today's multipliers).
  - A fill that writes each input point at the address that the drain has just read. The drain reads in output order, so the buffer order is permuted anew for every transform, and a change of length must restart that chain of permutations without a gap. A third buffer (350 kbit in all) avoids the chain, because fill and drain then use separate buffers.
  - Block-floating-point headroom gathered per pass instead of per stage buffer, and checkers rewritten for one shared engine.
- The IDFT has 178 multipliers of up to 19 x 18 bits, 48 in each of the first three stages and 32 in the last. A stage has as many butterfly lanes as its largest radix (10, 10, 10 and 6), and a transform whose radix at that stage is smaller leaves the other lanes idle.
- The IDFT is in ``kt_mud.f`` inside the transform pass, and ``make elab`` passes with it. The full-design ``make synth`` has not been run with it. ``make lint`` also lints it on its own (``lint-idft``). Synthesized alone (``make synth TOP=kt_idft RTL_F=rtl/idft/kt_idft_unit.f``), its netlist before placement meets the 3,125 ps clock with 106.9 ps worst slack, and the synthesis estimate with wires, clock tree and buffers meets it with 144 ps. Hold has not been timed and the unit has not been laid out. The equivalence check of its synthesized netlist starts from reset, lets the RTL power up in any state and compares the RAM macros at their pins only.
- The IDFT's timing rests on register copies that carry the ``keep`` attribute. A flow that ignores the attribute merges the copies into registers of high fanout, and the unit then misses the clock again. The copies cost about 3,100 registers and 2% of the unit's area.
- The IDFT's slack is small against the spread of synthesis results, because the synthesis tool trades spare time for area across the whole unit. Widening the butterfly hold registers alone moved the worst slack of a path in the output buffer, which that change does not touch, from 143.0 to 96.5 ps (``make synth TOP=kt_idft RTL_F=rtl/idft/kt_idft_unit.f``).
- Synthesis of the IDFT reports two nets that drive many register inputs, one of them 342 inputs of the lane root registers, and leaves their buffers to layout.
- The IDFT relies on its source for a supported N_RB, a stable length over the transform and ``last`` on the M-th point. Only the checker's assertions catch a broken contract, and the unit does not recover from one. The transform pass keeps the contract also when a job is aborted, by finishing the row in progress with whatever its buffer holds.
- The transform pass ``kt_dfts_pass`` synthesized alone with its IDFT (``make synth TOP=kt_dfts_pass RTL_F=rtl/idft/kt_dfts_unit.f``) meets 3,125 ps with 153.9 ps of worst slack in the netlist, in the IDFT, and with 5 ps by the synthesis estimate with wires, clock tree and buffers. Outside the IDFT the worst slack is 258.4 ps, in its copy of the SME's gain unit. Hold has not been timed and the unit has not been laid out.
- The transform pass costs one idle cycle per row, so a job with N = 1 streams 0.86 points per cycle into the IDFT (``make test-dfts_pass``). Rows are not aligned to the 128-byte beat, and a beat that holds the end of one row and the start of the next is read twice.
- The transform pass keeps one set of sums and one erase map, and relies on the scheduler hold to keep every other job off the SME link until its pass is done. The checker asserts this (``a_collector_alone``), and the pass would restart its sums for a new job that broke it.
- The unit test of the transform pass drives every symbol-0 beat of the allocation but only one in 16 of the other beats, which carry nothing but erase flags. It checks the IDFT outputs only as far as they reach the beats unchanged, because ``make test-idft`` holds the IDFT itself.
- The IDFT error bound is held against ``numpy.fft`` on 96 transforms of one seed (``make test-idft``) and against a direct double-precision transform on seven kinds of input at every length (``make test-model_selftest``). The IDFT has no formal proof.
- The inputs that ``idft_cases.py`` draws cannot tell a padding stage with g = 0 from one with g = 1, because the two differ only when the stage before leaves no headroom. Of the concentrated and saturating transforms that the C++ model adds to ``make test-idft``, one (M = 900) tells them apart.
- With the precoder export on both jobs, ``make perf`` measures 120,284 cycles per slot against 119,969 without it, but its two jobs draw channels of their own (860 steps promoted against 1,101), so the two figures do not compare like for like. On the same channels, a four-state run of the slot before the final merge took 119,796 cycles with the export and 119,854 without it. While the packer wrote the 33 lines of each block at 64 antennas and 8 layers as bursts of at most four lines, the slot took 128,018 cycles, because those bursts with the LLR runs exceeded the write port's burst rate (16 IDs, write responses 200 cycles after the last beat). The packer now writes bursts of up to 16 lines, and the channel tap's buffer peaks at 192 of its 256 beats without holding the link.
- The channel tap buffers 256 beats of 1,044 bits (about 267 kbit in a two-port RAM, not counted in the architecture's RAM table). It keeps all 16 layers of a beat, so at 8 layers half of every word is zero.
- The taps decide on the link's beat in the cycle it is offered (context lookup by tag, the test for subcarrier 12 r + 6 and the abort bit), and the ready of the ingress and scheduler links now passes through them. These paths have not been synthesized or timed.
- Of the channel tap's two drop rules, only the drop of an aborted job's channel with no inverse waiting has been seen in a run, of ``top_errors`` with the export bit set on every job, which is not a committed test. The drop of a channel while the key of a later inverse waits (cover point ``c_drop_behind_inverse``) needs an abort that falls while the precoder still waits for the channel of an earlier RB of the job, and it was not seen in that run.
- The scratch read error of ``top_dfts_errors`` accepts as the reported address any burst start from the start of the failing row, rounded down to a 128-byte beat, up to the failing byte within its 4 KB page, because the specification does not fix how a row read is split into bursts.
- The scratch fence monitor counts a scratch write burst as answered once its address is ``TIMEOUT`` cycles old, while the block times the response from the burst's last data beat. A scratch read issued in between is not reported.
- After a scratch write error the scratch bytes of the failed burst's 4 KB page are not known, so the model claims no LLR of a row that reads that page. ``top_dfts_errors`` checks that every such LLR is written exactly once, not its value.
- A reset is tested at one point of the transform pass (``top_dfts_reset``, a few hundred cycles after the first scratch read). Resets while the fence waits or while the last transform LLRs are written are not tested.
- ``top_dfts`` draws up to 8 layers and 16 RBs per job at its default plusargs, beside one 270-RB job. Sixteen layers run only with ``+max_layers=16``.
- ``top_dfts_faded`` compares with the float model only LLRs below 120 in magnitude. Saturated LLRs are held bit-exact against the C++ model only.
- The precoder export drops the lines of an aborted job at its output, but still computes the job's RBs. It pairs the channel and the inverse of an RB by arrival order, so a unit upstream that drops one half of an aborted job's RB and not the other would pair the wrong halves (the checker's ``a_same_subcarrier`` fires). The wiring must deliver both halves of every RB or neither, or the unit must match them by tag and subcarrier.
- The precoder's shared exponent comes from the bound ``(A^-1)_ii`` on every column, not from the largest weight, so a column spread evenly over 64 antennas uses about 12 of the 16 bits. One exponent per RB also leaves the strong layers' columns with fewer bits than the weak layer's at a large power spread.
- The precoder's error bound is a first-order bound and is claimed only where ``kappa^1.5 U 2^-14.5 <= 1/8``. Of the 90 drawn blocks of ``make test-precoder``, 9 (square 16-antenna channels and identical users) are outside that range and are held bit-exact only.
- The precoder test takes X as the correctly rounded inverse of A' in most RBs. Only 12 RBs take the Cholesky engine's inverse (from the C++ model), and for those the error is measured (at most 0.30 of the bound on 9 of them) but no bound is stated.
- The precoder reads the lower triangle of X from the full rows that the link delivers. This equals the specification's ``conj(X_ij)`` for every value of the symmetric 18-bit format, and would differ only for a component of -2^17, which no unit produces.
- The precoder has 32 complex MAC lanes, against about 16 in the architecture, because (64, 16) needs 16,384 complex MACs per RB within 984 cycles. At eight layers or fewer half of them are idle.
- Synthesized alone, the precoder meets the clock before placement with 61.5 ps to spare, but the synthesis tool's layout estimate leaves only 10 ps. It has not been laid out, and the full-design ``make synth`` has not been run since it joined ``kt_mud.f``. Its slot RAMs are 32 and 16 words deep, so they fill only part of each 64-word macro (154 macros, 8,691 um^2).
- The precoder export has no formal proof.
- A ``FAILED`` subcarrier 6 cannot be produced from the ports (see the design review), so the ``FAILED`` header and the zero block of such an RB are checked only in ``model_selftest`` and ``precoder``. ``top_precoder`` reaches ``LOADED``, zero columns (one layer and every layer), ``CLIP_CHANNEL``, a passing step and a promoted step at subcarrier 6, and fails if any of them is missed.
- The top-level precoder tests hold the design's blocks bit-exact against the job model, which forms them with the same stage functions that the unit test checks (``kt_model_precoder``). Only ``top_precoder_conjugate`` holds the blocks against the floating-point model, on its own jobs. It prints their error against the double-precision ``conj(H A^-1)`` without a limit, because the bound of ``doc/arithmetic.rst`` assumes a correctly rounded inverse and the Cholesky engine adds its own error.
- ``top_precoder_conjugate`` measures the downlink leak only on RBs without ``LOADED``, ``FAILED`` or ``CLIP_CHANNEL`` and with at least two valid layers. Its jobs run at 20 dB SNR on 16 to 64 antennas with up to 16 layers. A square 16 x 16 channel leaks up to -5 dB in the float model as well, so it is left out.
- The precoder error bound of ``doc/arithmetic.rst`` is claimed only where ``kappa^1.5 U 2^-14.5 <= 1/8``. After a loading of 2^-8 the 34 ``LOADED`` RBs of ``make test-model_selftest`` (identical layers without noise) have kappa from 170 to several hundred, so none of them is inside the claim. Their weights are held only against the float value of their own inverse, with the hn and output terms of the bound.
- The random RBs of ``make test-model_selftest`` reach EW from -34 to -14 and channel exponents from 0 to 14. The ends of the range -59 to 9 that the specification states for the precoder exponent are not exercised.
- The scheduler's step result buffer holds 32 rows of 640 bits (about 20 kbit) beside the inverse store, because Cholesky and step results share the store's one write port and the step response has no ready.
- A promoted subcarrier holds its inverse-store entry from its step through its Cholesky inverse until the feed reads it, about 330 cycles at 8 layers (about 90 in the step engine and 250 in the Cholesky engine, read from a trace of ``top_promotion_rate``).
- The step reader sends one request at a time. Before the window banks were split, a request took 34 cycles on average from start to its last row in the same trace, because it waited for the window's read port.
- The window's two banks serve the feed, the Cholesky request reader and the step reader, at most one reader per bank and cycle, so two readers whose next words share a parity wait for each other. In adaptive mode at S = 12 that is about 24 words per subcarrier at 8 layers and 60 at 16, against 33 and 82 cycles. Full promotion needs 34 and 94 words.
- The entry information beside the store (exponents, flags, step error, layer and channel exponents) is kept in flops for 32 entries, about 5 kbit.
- The engines of ``make test-sched`` are behavioral models that return fixed functions of each request, so the unit test checks the routing of base inverses, results, flags and order, not the step arithmetic.
- The packer trusts the transform pass to send its beats in the order of the beat format. ``kt_pack_pass`` ends a layer's last line on the beat of symbol 11 that holds the last time point, and only the checker's ``a_pass_order`` catches a broken sequence.
- The transform-pass LLRs and the precoder lines use ``kt_pack_lines`` queues of eight and 16 525-bit lines, which ``kt_fifo`` places in two-port RAMs. The synthesis figures below were taken with a precoder queue of eight lines.
- Synthesized alone behind its flat-port wrapper (``make synth TOP=kt_pack_flat RTL_F=syn/kt_pack_flat.f``), the packer takes 54,376 cells and 34,847 um^2. The synthesis estimate with wires, clock tree and buffers meets 3,125 ps with 212 ps to spare, but the netlist itself misses it by 138 ps. Its worst path runs from the context port, which the wrapper gives an input delay of 625 ps, through the three-operand sum of a layer's LLR base in ``kt_pack_pass``. Paths from the first-beat flag of ``kt_pack_pass`` through its emit decision into the output stage of the line queue miss by up to 114 ps on unbuffered nets of high fanout. The packer has not been laid out.
- The fault map of a job with DFT-s-OFDM layers is written during retirement, before the transform pass ends, and only its status record waits for the pass.
- Verilator compiles every process of the top-level testbench into one C++ coroutine, with the tasks and functions that it calls inlined. While one process ran every test, that coroutine had 361,000 lines and filled a 30 MB file, which took most of the 37 minutes of the build (``make perf``). The core and job-path tests now run in a process each, and the DFT-s-OFDM and precoder tests in one process per group, so the largest coroutine (``top_irq_race``) has about 70,000 lines. A test added to one of the two groups still grows the coroutine of its group.
- With the test processes split, most of the build of the top-level testbench is the design itself. With coverage on and ``JOBS=2`` the build took 15.4 minutes, 23.7 CPU minutes, on this machine while other jobs kept it loaded (``make top-tb SIM=verilator JOBS=2`` with the Verilator flags of ``make coverage``). Without coverage it took 7.5 minutes, 11.7 CPU minutes (``make test-top_smoke SIM=verilator JOBS=2``, which builds the testbench and runs the smoke test). The largest generated file is now 7.9 MB, the coverage set-up of the design, against 30 MB before. The files of the test processes compile without optimization (``dv/tb/kt_tb_opt.mk``), which saves about 5 CPU minutes, while the design's files keep ``-Os`` and take most of the 23.7 CPU minutes. The 32 tests of that build took 684 s in all, against 649 s with the test processes at ``-Os`` in the coverage run, and ``top_random`` alone took 7% more CPU time.
- ``top_write_timeout`` failed once in the four-state simulator, on a random stream that no seed gives (the test processes had not yet been seeded from ``+seed``). The error log entry of the job whose ``WREADY`` was held gave address ``0x0100046780`` with detail 3, the model's address for the job was zero, and the model refused the entry. Seeds 1 to 30 pass, and the cause has not been looked into.
- The transform pass and the small-matrix engine each end their output FIFO with the same discard of an aborted job's head beat (``kt_dfts_pass.sv`` and ``kt_sme.sv``). The two are kept apart, because the engine's copy shares its register block with the engine's occupancy count.
