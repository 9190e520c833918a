Known issues
============

Every open item of the block stands here with its reason, and each measured figure names the make target or test that measured it. A failing test listed here still runs in every ``make test`` and is counted as failed, but does not fail the run. ``make mutants`` and ``make coverage`` read the surviving mutants and the missed cover point under "Weaknesses" in the same way. How the units work and the figures of the units that meet their targets are in ``doc/design.rst``.

Failing tests
-------------

- Test ``top_promotion_rate`` fails, because a 24-RB job at 64 antennas and 8 layers with every step promoted takes up to 13,824 cycles against 13,334 in exact mode (3.7% more, seeds 5 and 8 of ``make test-top_promotion_rate SEED=n`` for n = 1 to 20), and the test allows 1% more. The seed draws the channels and samples, but the test's memory withholds no ready, and exact mode took 13,334 cycles at every seed and full promotion 13,823 or 13,824. With ready withheld on 10% of cycles (``TOP_PLUSARGS=+stall_pct=10``) the same seeds take up to 4.2% longer (14,646 cycles against 14,060 at seed 15) and at least 3.0%. The exact and the promoted job of the test draw channels of their own. On the RTL before the packer's larger gathers it took 12,804 cycles against 12,321 (3.9%), and the whole loss lay in the job's last group. Its 12 subcarriers leave at 24 cycles each once their inverses are known, and the base inverse was in the store 139 cycles after the job's last subcarrier arrived, so the last one could not leave before 139 + 12 x 24 = 427 cycles, against the 422 that the test allowed. That trace has not been repeated on this RTL. No change inside the scheduler meets the test, and the trace of the group is in ``doc/design.rst`` (section "Scheduler"). Meeting it needs a shorter Cholesky latency for the base, a faster step engine, or Cholesky inverses computed ahead of the step result.
- Test ``dma_rd_rate`` fails, because the sample read manager moves 0.883 beats per cycle at 200-cycle latency with 10% of ``RVALID`` withheld, against one beat per cycle less the withheld share, which is 0.901 there (``make test-dma_rd_rate``, 9,600 beats in 10,867 cycles with 1,075 withheld). The channel manager meets its bound at 0.903 (19,200 beats in 21,270 cycles with 2,070 withheld). At seeds 1 to 6 the sample manager measured 0.882 to 0.888 against bounds of 0.898 to 0.903, and the channel manager met its bound with no idle cycle. The window runs from the port's first beat to its last, so it holds neither the first latency nor the drain, and the test allows no cycle beyond the withheld ones.
- The sample manager runs out of IDs. The test's rows of 24 beats of 128 bytes cross a 4 KB boundary in 8 of every 12 requests, so its bursts average 14.4 beats and 16 IDs hold about 230 beats. Each ID stays reserved for the 200-cycle latency, for the delivery of its burst, which the memory interleaves with the others, and for four cycles from the final beat to the next address handshake on that ID. At seed 1, 128 of the 192 idle cycles in the window had all 16 bursts outstanding and the other 64 had 15, and at seeds 2 to 6 about half of 132 to 196 idle cycles (47% to 54%) had all 16. The channel rows of 48 beats of 64 bytes give bursts of 28.2 beats on average, which cover the latency with the same 16 IDs. Meeting the bound needs more read IDs, longer bursts or an earlier release of the ID, and none of these is a slip of a line or two.

Missing features
----------------

No feature of the specification is missing from the default build. Every unit runs at the top level, the IDFT with its transform pass and the precoder export included.

Targets not met or not measured
-------------------------------

- Adaptive mode with every step promoted is to run no slower than exact mode. On the full carrier it takes up to 0.66% longer alone (121,722 cycles against 120,919) and up to 0.43% longer per slot for two slots back to back (119,884 against 119,371), both at seed 1 of seeds 1 to 4 of ``make perf-promotion``. That target runs only this comparison of ``make perf``, on channels drawn for it. The other seeds gave 0.41% to 0.51% alone and -0.06% to 0.32% for two slots. ``make perf`` fails on both comparisons at seed 1 as well, and its other lines pass. A 24-RB job takes up to 4.2% longer with ready withheld on 10% of cycles and up to 3.7% longer without (``top_promotion_rate``, listed above).
- A 270-RB adaptive job at 64 antennas and 8 layers takes 175,692 cycles with one DFT-s-OFDM layer and 214,935 with two (``make perf``, design figures), against 119,630 per CP-OFDM slot of 273 RBs. The second layer adds 39,243 cycles, about one point per cycle, but the first adds about 56,000. The rest is close to the fill of the IDFT's four stage buffers and its output buffer (5 x 3,240 cycles). That reading of the figures has not been measured.
- An exact job at 32 antennas, 16 layers and 136 RBs takes 134,062 cycles (``make perf``, design figure), 82.1 cycles per subcarrier, against the Gram array's 41 and the 58 window words per subcarrier of the scheduler at 16 layers. The figure is close to the Cholesky interval C(U) = 82 of the cycle bound, but what sets it has not been traced.
- The full-size design meets 3,125 ps at the slow corner by the synthesis estimate with 69 ps to spare (``make synth``), but three units miss the clock on the unbuffered netlist, by up to 12,190.2 ps in the IDFT behind an inverter that drives 328 loads unbuffered (``make synth-paths``). The clock has not been timed on a layout of the full design. The figures per unit are in ``doc/design.rst`` (section "Synthesis of the units").
- The cost of the precoder export has not been measured on equal channels. With the export on both jobs ``make perf`` measures 119,739 cycles per slot against 119,630 without it, but its two jobs draw channels of their own (531 and 586 steps promoted against 0 and 4), so the two figures do not compare like for like.
- CI aims at half an hour, and ``.ci/run`` must finish within the hour on a two-core machine. On this RTL the clean-clone run took 43.0 minutes on eight cores shared with a layout and equivalence proofs, and 80.6 minutes confined to two cores beside an equivalence proof (9,632 s of CPU, of which 4,488 s in ``make coverage``), against 45.8 minutes and 5,172 s of CPU on two cores for the RTL and tests of release 1.0 before the read manager's fix. By the CPU of each run in the eight-core run, the new top-level tests and the interval check of ``make test-sme_step`` at every U take about 1,000 s of it. The run has not been repeated on an idle machine, and the rest of the growth has not been traced.
- ``sched:progress`` of ``make formal`` takes about 400 s of CPU, above the five minutes aimed at for one task.
- The top-level coverage runs of ``.ci/run`` start only once every unit run has started, so on a machine with many cores they may leave a tail behind the other steps. In the two-core run of ``README.rst`` the two cores stayed busy throughout, and the tail has not been measured on eight cores. The ``top_min`` coverage build compiles at -O0 for three short runs (about 220 s of CPU), because its top parameters differ from those of the default testbench and it cannot share that build.

Sign-off limits
---------------

Every unit is laid out, and every routed netlist is proved equal to its RTL, as described in ``doc/design.rst`` (sections "Synthesis of the units", "Layout of the units" and "Equivalence of the routed units"). What those runs leave open, and the thin margins, are these.

Layout:

- The full design has not been laid out. Each unit is laid out alone (``make pnr PNR_UNITS=<unit>``). On the RTL of this release fifteen units route with no rule error and no negative setup or hold slack at either corner: the whole demapper, the demapper lane, the Cholesky core, the whole Cholesky engine with its five cores as hard macros, the packer, both DMA managers, the registers with the job queue, the scheduler, the precoder with its two taps, the ingress, the Gram array at 64 lanes, the transform pass with its IDFT and input mux, the tile fetch with both read arbiters, and the small-matrix engine.
- Every module of the default build is in a unit of ``PNR_UNITS``. Two instances are laid out only at other parameters: the channel read manager (``u_dma_chn``, 512-bit data) is laid out as the 1,024-bit sample manager, and the Gram array at 64 lanes.
- The Cholesky core, routed on M2 to M6 so that the engine can pass over it, meets hold by only 6.3 ps at WC and 8.6 ps at BC (``make pnr PNR_UNITS=kt_chol_core``).
- The small-matrix engine meets hold at BC with 13.0 ps only by a repair margin of 45 ps, which inserts 85,664 hold buffers, 6.8% of its cells (``make pnr PNR_UNITS=kt_sme_flat``). With 25 ps it inserted 8,636 and missed hold at BC by 8.7 ps. A margin between the two, or a tree that narrows the skew at BC, has not been tried.
- The whole Cholesky engine meets setup at WC by only 23.8 ps, on the completion pick from the done flags of one core to the accept input of another (``make pnr PNR_UNITS=kt_chol_flat``). Its floorplan is drawn for the pin edges that the core's own layout chose, which nothing fixes, so a new layout of the core can need a new floorplan of the engine. The wires of the engine pass over the cores on M7, and their coupling to the cores' own wires is in neither the cores' timing models nor the engine's extraction.
- The port timing of the unit layouts assumes that every neighbouring unit sees the same clock insertion delay as the unit itself. The input hold and output setup checks are pessimistic, and the input setup check is optimistic by the spread of the insertion delay.

Equivalence:

- Every routed netlist of this RTL (``doc/design.rst``, section "Equivalence of the routed units") is proved equal to its RTL wherever the RTL is defined (``EQ_GOLDEN_X=dont_care``). The full claim, in which the netlist must agree whatever value an unknown of the reference holds, is not part of the sign-off, and ``doc/design.rst`` names the layouts that also passed it.
- The unknown values of the Cholesky core and the whole engine were traced, and two of the three are neither storage before its first write nor a register without reset. The core's ``x Const`` is the default of the two-way select that loads ``flush``, which is never loaded. Its ``x Index`` is the padded fourth entry of the context view: the RTL reads zero at context 3 of ``view[grant_ctx]`` and ``view[adopt_ctx]``, but the reference selects among the three written entries and reads x there, so the proof lets the netlist take any value at that index. Whether the index can reach 3 has not been shown. The engine's ``x Index`` is the response read ``core_x_data[core_of(read_unit)]`` in ``kt_chol.sv``, which has five entries and a 3-bit index. ``core_of`` returns only 0 to 4, so the read cannot pass the end, but the array is not padded to a power of two as the core flags beside it are.
- The unknown constants of the ingress, the packer, both DMA managers, the fetch unit and the transform pass are the defaults of selects that are never loaded, and the registers with the job queue have none. The precoder's come from flop-array entries that are written part by part but always whole. The ingress's ``x Index`` is the read of slot 3 of its three-slot arrays at ``chan0_tile``, ``chan0_count``, ``smp0_tile`` and ``smp0_count``, which the reference takes without the zero padding of the RTL, and the slot number there comes from a search of slots 0 to 2 and can never be 3. The transform pass's ``x Index`` marks a read whose four-bit index cannot pass the end of its 16 entries.
- The traced unknown values of the Gram array, the whole demapper and the small-matrix engine are not storage before its first write or registers without reset. They are defaults of selects that are never loaded and the arms of reads past the end of the Gram array's ``y_store`` and of the flop FIFOs (the demapper's output FIFO and the Gram array's row queue), which the RTL's own bound tests mask. The engine's ``x Index`` has no unknown value behind it. The scheduler's reference holds none (``doc/design.rst``, section "Equivalence of the routed units").
- The IDFT's four stages, output unit and frame buffers, each synthesized alone on this RTL, are proved equal to their RTL with the full claim (``make equiv EQ_UNIT=kt_idft_stage EQ_F=syn/kt_idft_flat.f EQ_PARAMS=STAGE=n``, and ``EQ_UNIT=kt_idft_out`` and ``EQ_UNIT=kt_idft_banks`` alike), and the IDFT inside the routed transform pass is proved with that unit.
- The scheduler's feed phase and transform-pass hold are now written under one enable, which removes two unknown constants of its reference. The feed change is proved equal to the earlier RTL by an induction check of Yosys behind a flat wrapper, but the hold change has no completed proof against the earlier RTL, because the check on the whole scheduler ran out of its 30-minute budget. It rests on reasoning and on ``make test-sched`` and ``make test-sched_sme`` printing exactly what they print on the earlier RTL.

Synthesis:

- Three units of the full-size ``make synth`` miss the clock on the unbuffered netlist: the transform pass with the IDFT (-12,190.2 ps), the scheduler (-2,567.2 ps) and the precoder's channel tap (-440.7 ps), each with its worst path from ``make synth-paths``. Each is set by one inverter of the smallest size that drives 328, 160 and 70 loads unbuffered. The routed transform pass, scheduler and precoder with its taps meet setup on this RTL. In the run before the read manager's fix the small-matrix engine and the precoder missed too, by 49.6 and 19.6 ps on ripple chains that the estimate accepts, so such small misses come and go between runs.
- The small-matrix engine synthesized alone misses the clock on its netlist by 149.4 ps (TNS -1,356.7 ps) on 34 endpoints, all in the first product and shift of the gain (``make synth TOP=kt_sme_flat RTL_F=syn/kt_sme_flat.f``). Its estimate meets the clock and its layout meets setup.
- The packer synthesized alone misses the clock on its netlist by 336.4 ps from its context port and by 211.4 ps from a register, in the context select and the sum of the LLR base (``make synth TOP=kt_pack_flat RTL_F=syn/kt_pack_flat.f`` and ``make synth-paths TOP=kt_pack_flat`` on this RTL). Its estimate (+47 ps) and its layout meet it. In the full-size run the packer meets the clock on its netlist with +188.4 ps.
- The unit runs of ``make synth`` in ``doc/design.rst`` other than the demapper's and the packer's were taken on the earlier RTL. Several predate even the earlier RTL of the unit layouts. The small-matrix engine row of the unit table was taken on the equalization engine alone, the step engine row behind a wrapper that the shared array has since removed, and the transform pass run on the 21-bit IDFT. The whole IDFT with 23-bit values has been synthesized only inside the full-size run.
- The precoder taps, which decide on a link's beat in the cycle it is offered and pass the ready of the ingress and scheduler links, are synthesized and timed only inside the precoder unit, whose layout meets the clock, and in the full-size run. The operand selection in front of the shared array of the small-matrix engine and the eight-term group sum of the norm are timed only inside the engine's layout and the full-size run.
- The flat synthesis of the top with the Gram array at 64 lanes ran out of memory at 13.3 GB after 18 minutes on the earlier RTL, so ``make netlist`` keeps every module with its own ports. Nothing is optimised across module borders there, and its estimate on this RTL (91 ps short of 3,125 ps, with no path across a border timed) is not that of a flat build.

Netlist simulation:

- Only ``top_smoke`` at seed 1 has run on the netlist of ``make netlist`` (``make netlist-test``, passed on this RTL). The netlist build of the top testbench has no RE monitor and no bound checkers, so it checks the ports only, not the equalized symbols, the RE count per job or the error bound. The full-size netlist has not been simulated.
- The synthesis of ``make netlist`` made 3,182 register bits constant on this RTL. Those that no reset sets are taken to power up at that constant, so ``make netlist-xstart`` does not see them start unknown. The RTL X-start check (``make test-top_xstart``) starts them unknown and passes.

Weaknesses
----------

Design
~~~~~~

- The Cholesky engine has 80 complex MACs (five cores of 16 lanes) against the architecture's 32 to 48, and 660 kbit of context storage. ``make test-chol_rate`` measures 70.9 cycles per 16 x 16 inverse on five cores, about 355 cycles of one core, so three cores would need about 118 cycles against the 82 allowed. Dropping cores alone does not reach the architecture's figure, and a reduction that fills the lanes better has not been designed.
- The scheduler's window takes 534 kbit and its inverse store 147 kbit, against the architecture's 380 and 80, because the upper triangle is not packed. The step result buffer (about 20 kbit) and the entry information (about 5 kbit of flops) come on top.
- The IDFT keeps a ping-pong pair of 3,240 x 43-bit banks in each of its four stages and in its output buffer, 1.39 Mbit in all against the 210 kbit of the architecture, because every stage reads a whole transform in its own order. The smaller unit is not built, and ``doc/design.rst`` gives what it would take.
- The precoder has 32 complex MAC lanes, against about 16 in the architecture, because (64, 16) needs 16,384 complex MACs per RB within 984 cycles. At eight layers or fewer half of them are idle.
- The channel tap buffers 256 beats of 1,044 bits (about 267 kbit in a two-port RAM, not counted in the architecture's RAM table). It keeps all 16 layers of a beat, so at 8 layers half of every word is zero.
- The gain and the initializers of the small-matrix engine keep their own multipliers, against the specification's one array for every product of the engine. On the array the gain would make the engine miss its 48 cycles per subcarrier at U = 16 (``doc/design.rst``, section "Equalization").
- At 16 layers adaptive mode is bound by the small-matrix engine, at 129.1 cycles per subcarrier at (64, 16) against the Gram array's 82, and 24.5 at (64, 8) against 33 (``make test-sme_step``, both streams busy). Approximate mode takes 63.0, 62.9 and 66.1 cycles per subcarrier at (64, 8) for K = 1, 2 and 3, and 134.9, 179.6 and 229.8 at (64, 16), bound by the step intake and the initializer rather than by the array.
- At 16 layers the scheduler takes 58.0 cycles per subcarrier in exact mode beside the engine's 48 (``make test-sched_sme``). The Gram array's 82 cycles hide it at 64 antennas, but at 32 antennas and 16 layers (41 cycles) it would bound exact jobs.
- The small-matrix engine needs 12 ceil(U/4) output cycles per subcarrier, so four layer-REs per cycle hold only when U is a multiple of 4.
- The drain of the packer reads 3 G + 1 bank slots per run, 13 cycles at G = 4, close to the write port's pace of about 13.3 cycles per burst at 16 outstanding. At (64, 16) the Gram array still sets the rate (``make perf``).
- The RAM and FIFO wrappers read zero past a depth that is not a power of two, and the Gram array and the ingress read padded copies. No test reaches those zero arms, so they add branches that ``make coverage`` counts as missed.
- A read or write port whose ARREADY or AWREADY never comes while IDs are still free times its bursts out one by one, and only raises the fatal event once all 16 IDs are held.
- Each DMA manager issues at most one burst address every two cycles, so a stream of one-beat bursts would be capped at half a beat per cycle.
- ``kt_dma_rd`` with data below 128 bits would make a burst of zero beats at a 4 KB boundary, because the page's beat count does not fit its 9-bit count. The design uses 512 and 1,024 bits only, and that limit has no elaboration check.
- The write manager orders a job's write errors by the cycle in which each burst failed, and ``doc/interface.rst`` places an error response's failure in the cycle after its handshake. A timeout in the cycle after an error response of the same job therefore ties with it and goes first when its burst was issued first. ``dma_wr`` and ``kt_dma_wr_chk`` count failure times by that rule, and no test places a timeout in that cycle on purpose.
- The precoder export pairs the channel and the inverse of an RB by arrival order, so a unit upstream that drops one half of an aborted job's RB and not the other would pair the wrong halves (the checker's ``a_same_subcarrier`` fires). The wiring must deliver both halves of every RB or neither, or the unit must match them by tag and subcarrier. The export also computes every RB of an aborted job and drops only its lines.
- The precoder's shared exponent comes from the bound ``(A^-1)_ii`` on every column, not from the largest weight, so a column spread evenly over 64 antennas uses about 12 of the 16 bits. One exponent per RB also leaves the strong layers' columns with fewer bits than the weak layer's at a large power spread.
- The packer trusts the transform pass to send its beats in the order of the beat format. ``kt_pack_pass`` ends a layer's last line on the beat of symbol 11 that holds the last time point, and only the checker's ``a_pass_order`` catches a broken sequence.
- ``kt_pack_lines`` drops a line of an aborted job only when no taken burst still owes data, which is right only while its consumer takes the bursts of the oldest job alone. A consumer that took a later job's burst while an aborted job's unclosed lines sat ahead of it would send those lines as that burst's data. ``kt_pack`` keeps the rule, and ``kt_pack_lines_chk`` asserts that every data beat belongs to the oldest burst taken.
- The run requests of ``kt_pack_lines`` and ``kt_pack_drain`` fall without a take when their job is aborted. ``kt_pack`` decides on a take in the cycle it sees the request, so nothing is lost, but neither output is a valid and ready handshake that another consumer could hold.
- The IDFT relies on its source for a supported N_RB, a stable length over the transform and ``last`` on the M-th point. Only the checker's assertions catch a broken contract, and the unit does not recover from one.
- The transform pass keeps one set of sums and one erase map, and relies on the scheduler hold to keep every other job off the SME link until its pass is done. The checker asserts this (``a_collector_alone``), and the pass would restart its sums for a new job that broke it.
- The transform pass reads a beat that holds the end of one row and the start of the next twice, because rows are not aligned to the 128-byte beat.
- The IDFT's timing rests on register copies that carry the ``keep`` attribute. A flow that ignores the attribute merges the copies into registers of high fanout, and the unit then misses the clock again.
- The IDFT's slack is small against the spread of synthesis results, because the synthesis tool trades spare time for area across the whole unit (``doc/design.rst``, section "Synthesis of the units").
- ``kt_pack.sv`` holds 824 lines, past the size at which the house style splits a module. ``kt_bp_sched.sv``, ``kt_sme.sv`` and ``kt_idft_stage.sv`` are between 685 and 728 lines, and ``kt_sme_step_init.sv`` 601, with their declarations and comments.

Accuracy and error bounds
~~~~~~~~~~~~~~~~~~~~~~~~~

- Approximate mode at 64 antennas and 8 layers stays near -20 dB with K = 1, because ||R||_F^2 of both initializers is near one on independent channels there, and several subcarriers are promoted (``approximate_report`` in ``top_accuracy_modes``).
- The error bound of a passing step is tight where b dominates. Over 600 random steps of ``model_selftest`` the worst equalized vector reaches 0.999 of the bound, and 0.973 on the design in ``top_bound`` (steps at one or two layers, where the residual meets b), so a design that rounds one step differently can exceed it.
- The bound monitor takes the quantization term of the step's error bound from the bit-true model's roundings of the same step, because no fixed term bounds the rounding of the iterates. A fixed term of 2^-11 U ||x|| + 2^-12 sqrt(U) in its place is exceeded at 40 dB between layers (1.037 of it in ``make test-top_bound``). A design that rounds a step differently fails the bit-exact comparison first.
- In approximate mode at 40 dB between layers, steps pass only at two layers or at low SNR in ``top_bound``. At four or eight layers and 30 dB every such step is promoted, so the bound is held there on few layers only. The bound monitor assumes that job IDs are unique within a run, which every test keeps.
- The robustness share of target 3 takes a step as over the bound from a double-precision base inverse, while the design steps from an 18-bit one. Steps within that rounding of tau can go either way, which the 99% share allows.
- In ``adaptive_accuracy`` at 3% delay spread every non-base step exceeds tau = 2^-5 in the float model as well, so the -30 dB figure there rests on promotion. The jobs at 1% delay spread carry steps that pass.
- ``make perf`` draws channels with taps up to 40 samples of a 4096-point symbol (1%), so target 1 is measured at the promotion load of the channels it draws, which at seed 1 on this RTL is 0 and 4 of the 3,003 steps of each job, against 317 and 309 on the RTL before the packer's larger gathers. Full promotion is measured apart, on jobs with tau = 0. ``top_promotion_rate`` compares full promotion with exact mode within 1%, because the two runs see different channel data, although at seeds 1 to 20 the channel data moved its cycle counts by one cycle at most.
- ``make perf`` draws each job's inputs when the job is built, after the earlier jobs have run, so a change of timing gives later jobs other channels. On the earlier RTL at seeds 2 and 3 full promotion was 1.18% slower and 0.09% faster than exact mode alone, and 0.14% and 0.37% slower in two slots, so the full-promotion comparison of ``make perf`` varies with the seed by more than the margin it tests. On this RTL ``make perf`` has run at seed 1 only, and its full-promotion comparison alone at seeds 1 to 4 (``make perf-promotion``).
- The IDFT error bound is not derived for every input. The estimate for twiddle errors that line up under a saturated peak is about 20 LSB against the peak limit of 22 LSB. Full-scale corners reach 0.08 of the RMS limit and 0.25 of the peak limit (``make test-model_idft_saturation``), and inputs that gather their energy into one stage reach 0.45 and 0.29 (``make test-model_idft_gathered``). ``make test-idft`` holds the bound against ``numpy.fft`` on 97 transforms of one seed only.
- The precoder's error bound is a first-order bound and is claimed only where ``kappa^1.5 U 2^-14.5 <= 1/8``. Of the 90 drawn blocks of ``make test-precoder``, 9 (square 16-antenna channels and identical users) are outside that range and are held bit-exact only. After a loading of 2^-8 the 34 ``LOADED`` RBs of ``make test-model_selftest`` (identical layers without noise) have kappa from 170 to several hundred, so none of them is inside the claim. Their weights are held only against the float value of their own inverse, with the hn and output terms of the bound.
- The precoder test takes X as the correctly rounded inverse of A' in most RBs. Only 12 RBs take the Cholesky engine's inverse (from the C++ model), and for those the error is measured (at most 0.30 of the bound on 9 of them) but no bound is stated.
- The top-level precoder tests hold the blocks bit-exact against the job model, which uses the same stage functions as the unit test (``kt_model_precoder``). Only ``top_precoder_conjugate`` holds them against the floating-point model, and it prints their error against the double-precision ``conj(H A^-1)`` without a limit, because the bound of ``doc/arithmetic.rst`` assumes a correctly rounded inverse.
- ``top_precoder_conjugate`` measures the downlink leak only on RBs without ``LOADED``, ``FAILED`` or ``CLIP_CHANNEL`` and with at least two valid layers. Its jobs run at 20 dB SNR on 16 to 64 antennas with up to 16 layers. A square 16 x 16 channel leaks up to -5 dB in the float model as well, so it is left out.
- The random RBs of ``make test-model_selftest`` reach EW from -34 to -14 and channel exponents from 0 to 14. The ends of the range -59 to 9 that the specification states for the precoder exponent are not exercised.
- ``top_dfts_faded`` compares with the float model only LLRs below 120 in magnitude. Saturated LLRs are held bit-exact against the C++ model only.

- The job queue starts the count of status word 0x1C at 4 when the descriptor's last beat reaches it, because the read manager hands that beat over two edges after it takes ``RLAST``. Nothing asserts that delay, so a change of the read manager's pipeline would shift the count without a failing check other than ``top_status_cycles``.

Tests
~~~~~

- A ``FAILED`` base cannot be produced from the ports (see the design review), so steps from a zero base are checked in ``model_selftest`` and the unit tests only. Likewise a ``FAILED`` subcarrier 6, so the ``FAILED`` header and the zero block of such an RB are checked only in ``model_selftest`` and ``precoder``.
- ``SEQUENCE_ERROR`` detail 3 cannot be caused at the ports, as the specification states, so only the unit test ``ingress`` reaches it.
- The step engine reads columns of Hermitian matrices as conjugated rows, so it needs A' with a real diagonal and base rows that are Hermitian entry for entry. ``a_req_diagonal_real`` and ``a_base_hermitian`` of ``kt_sme_step_chk`` hold in every test run, but ``doc/interface.rst`` does not state this on the step link.
- The concurrent assertions of the step checker and of ``kt_sme_step_bank_chk`` have not been shown to fail by a planted fault, and their cover points have not been measured. ``a_retire_once`` has not been shown to fail either, and the checker assertions that twin the properties of the formal proofs were shown to fail only through their twins in the harnesses, not in simulation.
- The Cholesky side of ``make test-sched_sme`` is a responder that returns the bit-true model's inverse after 15U to 25U cycles, not ``kt_chol``, and the transform-pass hold and the precoder taps are not exercised in it. The engines of ``make test-sched`` return fixed functions of each request.
- The bounded proofs of the read manager and of the scheduler run at small sizes and leave parts of each unit out (``doc/design.rst``, section "Formal proofs"). In simulation ``kt_bp_sched_chk`` checks a loose retirement gap, and only the proof checks that the X rows come from the subcarrier's own inverse by tag. The precoder export, the IDFT and the transform pass have no formal proof.
- The ingress checker bounds the number of channel banks held but does not count them exactly, and no test aborts a job between its first half streaming and its second half being announced.
- ``top_port_fatal`` arranges two error log entries in one cycle, the entry of a job whose status response is held and the read manager's fatal entry, over offsets of -2 to +2 cycles around the edge measured for the fatal entry in a run of its own. That the two reach the error logic in one cycle is inferred from those measurements and is not seen at the ports. Entries from more than two units in one cycle are not arranged.
- ``top_port_fatal`` allows the fatal entry up to 64 cycles after 2 ``TIMEOUT`` from the sixteenth address handshake, which is the test's margin and not the specification's. Its check that no write is taken while halted starts 1,500 cycles after the fatal event, because the specification does not bound the writes that the write manager may already have queued.
- An ``ERRLOG_POP`` of an empty log in the cycle of a new entry is not tested.
- ``top_status_cycles`` holds word 0x1C to at least three edges less than the span from the descriptor's ``RLAST`` to the status record's address handshake, and to at most 24 less, because the specification states the lead on an idle write port only. Every record of seeds 1 to 3 falls short by exactly three.
- The testbench prints a test as passed when only a checker assertion fired, so ``top_halt_offer``, ``top_tag_reuse`` and ``top_reset_edge`` show such a failure only in the simulator's exit status, which ``make test`` counts.
- ``dma_rd_rate`` is a failing test, so a later loss of the channel manager's rate would change its figures but not the count of failed tests.
- The checker properties that look back two or more cycles (``a_sum_token_issued``, ``a_norm_sum_from_group``, ``a_pass_write_from_read`` and ``a_rsp_from_beat``) look past a reset edge in the first cycles after it, so alone they do not show that a reset of one edge clears the pipelines they watch.
- ``top_port_fatal`` makes the read ports unusable only. The fatal entry of the write port (``WRITE_ERROR``, detail 3) is not reached at the top level.
- ``top_errlog_pop`` sees a dropped entry only as a missing ``irq``, so it accepts a drop whenever the pop came after the job's status response. A block that dropped an entry arriving in those few cycles would also pass. The entry of a rejected descriptor comes 5 cycles after its status response in most trials and 7 in some, so the test measures the edge on every trial and repeats trials until a pop meets an entry.
- ``top_irq_race`` finds the edge that sets ``DONE`` from the first cycle in which ``irq`` is high, because the specification has ``irq`` follow ``IRQ_STATUS``. A registered ``irq`` would shift the test's W1C write by one edge.
- ``top_rlast`` turns off the RLAST assertion of the read-port checkers for its whole run, because the memory model breaks RLAST on purpose. The count of planted faults that reached the port is checked instead.
- ``top_abort_wide`` places each timeout abort at the failing burst's address handshake plus ``TIMEOUT`` rather than observing it, and its check on reads of the aborted job fails only on reads after the job's status record, because the specification bounds no earlier ones. A late ``RLAST`` is not among its kinds of failure. ``top_rlast`` and the unit test ``dma_rd`` plant one, on jobs and bursts of their own.
- ``top_precoder_backpressure``, ``top_precoder_abort`` and ``top_dfts_backpressure`` stop the write port far longer than the 10% of withheld ready that the cycle bound assumes. Every cycle in which the port stood still after a job's count had started is added to that job's bound, so these tests check the bound of the specification plus the stopped time.
- ``top_port_fatal`` fails at seeds 19, 27, 30 and 52 of seeds 2 to 64 (``make test-top_port_fatal SEED=19``) with a status response one edge later than planned. The held status record there crosses a 4 KB page and goes out as two bursts, and the memory model, which answers out of order, returns the second burst's response first, so the response of the watched first burst comes one edge late. The two error log entries still meet within the test's window of two edges, and every byte is right. The test plans its edge from one burst, which is a limit of the test.
- ``top_irq_race`` fails at seeds 11 and 13 of seeds 2 to 16 (``make test-top_irq_race SEED=11``), with the W1C write one edge after the event finding ``DONE`` still set. The test measures the edge of ``DONE`` once, on the first job, and reuses it for later jobs whose run times differ by a cycle. This reading has not been confirmed with a waveform.
- The seed sweep before this release ran every top-level test at 5 to 65 further seeds (928 runs in the four-state simulator). Beside the two items above and ``top_promotion_rate`` it found one design fault, a stray read beat taken as the response of a burst whose address still waited for ``ARREADY``, which is fixed. ``top_stray_beat_s11`` and ``top_stray_beat_s12`` of ``make test`` run the stray-beat test at the two seeds that reach that case, and no directed phase of the test places a stray beat there on purpose.
- ``top_precoder_abort`` cannot see the abort of its timeout kind at the ports, so it takes the abort to fall ``TIMEOUT`` cycles after the failing burst's address handshake and cuts the write port's stop pieces so that this cycle lies inside one, at least 100 cycles from either end. A handshake more than about 3,900 cycles before the port stops could not be placed that way, and the test then fails. Seeds 1 to 10 pass (``make test-top_precoder_abort SEED=n``).
- In ``top_precoder`` at ``SEED=3`` the first job (32 antennas, 16 layers, 4 RBs) took 16,761 cycles against its cycle bound of 17,408 (96.3%), because its four RBs now form one packer group and the whole drain follows the last beat. It took 16,609 cycles (95.4%) with groups of two RBs. A short 16-layer job with more write backpressure could exceed the bound.
- The scratch fence monitor counts a scratch write burst as answered once its address is ``TIMEOUT`` cycles old, while the block times the response from the burst's last data beat. A scratch read issued in between is not reported.
- After a scratch write error the scratch bytes of the failed burst's 4 KB page are not known, so the model claims no LLR of a row that reads that page. ``top_dfts_errors`` checks that every such LLR is written exactly once, not its value.
- ``top_dfts`` draws up to 8 layers and 16 RBs per job at its default plusargs, beside one 270-RB job. Sixteen layers run only with ``+max_layers=16``.
- The unit test of the transform pass drives every symbol-0 beat of the allocation but only one in 16 of the other beats, which carry nothing but erase flags. It checks the IDFT outputs only as far as they reach the beats unchanged, because ``make test-idft`` holds the IDFT itself.
- Both drop rules of the channel tap are reached only in its unit test (``prec_tap``), whose inverse side is a model that offers keys in channel order with at most four waiting. At the top level only the drop of an aborted job's channel with no inverse waiting (``c_drop_aborted``) is reached, 29 times in ``top_precoder_abort`` (the coverage build at seed 1).
- ``c_drop_behind_inverse`` of the channel tap is not reached at the top level. In the 12 aborts of ``top_precoder_abort`` at seeds 1 and 2 the key of the next job's first inverse arrived during the last drop once (14 cycles before its end), in the cycle the last drop ended or one cycle later five times, and 32 to 327 cycles later in the other six. This suggests that the next inverse waits for the drops, which would leave the point unreachable from the ports. The timing figures come from a monitor of the cover conditions that was bound to the tap for these four-state runs and is not committed.
- The channel tap compares the subcarrier as well as the tag of the head channel with the front key. A tap that compared the tag alone passes ``prec_tap``, because keys arrive in channel order and a tag is not reused while the tap holds one of its channels, so the subcarrier compare only guards that contract.
- Whether ``top_abort_backpressure``, which lets the memory take write data ahead of the address (27 bursts at seed 1), reaches ``c_w_before_aw`` at the top level has not been measured. The unit test ``dma_wr`` reaches it.
- A test added to one of the two grouped processes of the top-level testbench (the DFT-s-OFDM and the precoder tests) grows the C++ coroutine of its group in the Verilator build.

Mutants and cover points
~~~~~~~~~~~~~~~~~~~~~~~~

``make mutants`` kills 59 of the 67 deliberate test bugs of ``dv/mutants/mutants.tsv``. Every survivor must be listed here. One that ``dv/mutants/equiv.tsv`` does not prove equivalent counts as waived, whatever its line says, and ``make mutants`` fails on more than two such survivors, on a waiver without its reason, on a survivor that is not listed, and on a mutant whose test ended without a verdict (a build error or a wall-clock time-out) unless it is proved equivalent.

- Mutant ``m20`` is proved equivalent, because the changed comparison differs only at a pivot of exactly 16 bits, where both forms give a shift of zero (``kt_chol_factor``).
- Mutant ``m30`` is proved equivalent, because the wrong reset value of the packer's request-shown flag lasts into the first cycle after reset only, when the request register is empty by its own reset (``kt_pack``). The flag (``req_shown_q``) is left unpaired in the table, and ``wr.req_valid`` is the only point left to SAT.
- Mutant ``m34`` is proved equivalent, because it widens the cast of the layer count from 6 to 7 bits in an unsigned comparison with a 6-bit index, and zero extension gives the same result at either width (``kt_precoder_out``).
- Mutant ``m67`` is proved equivalent, because the rounding function returns two more bits, which the assignment drops.
- Mutant ``m69`` is proved equivalent, because the carry-save helper builds a third word that its return value drops.
- Mutant ``m70`` is proved equivalent, because a wider cast of one term of the upper half sum gives the same value.
- Mutant ``m23`` is waived as equivalent by reasoning. It widens the lane array of the demapper's FIFO word from four lanes to six, and the two added lanes are never written or read. The wider word moves ``kt_fifo`` from flops to its RAM path, and ``make formal`` proves the same count, ready, valid and word order at the ports of both paths (``fifo:flops``, ``fifo:ram``). The equivalence passes cannot pair the two paths register for register, and the proof of ``kt_demap`` ended without a result after 6 minutes under a 6 GB memory limit, so it is not in ``dv/mutants/equiv.tsv``.
- Mutant ``m50`` is waived as equivalent by reasoning. It gives the slot state array of ``kt_sme_step_load`` a third entry that no index reaches, so the design is unchanged, and the equivalence proof of the module did not finish within 1,200 s.
- Mutant ``m74`` is killed only by the bounded proof ``step_store:bmc``, because both simulators take an index past the end of the four P line registers modulo their count, so no simulation can tell the mutant from the design. The proof follows one entry of row 4 to depth 10, compares four of its bits, writes zero to every other entry and leaves out R', W and reads in the cycle their row is written. That the store never looks at the data it holds is reasoned, not proved. ``kt_sme_step_store_chk`` asserts the same read-back in every simulation at full width, but cannot catch ``m74`` either.
- Rows ``m24`` and ``m14`` plant their faults in modules that two units share (``kt_dma_port_timeout`` and ``kt_grant``), while only ``dma_rd`` and ``dma_fetch`` run against them.
- Seven kills rest on checker assertions alone and not on output data: ``m01``, ``m26``, ``m35``, ``m39``, ``m44``, ``m45`` and ``m47`` (``doc/design.rst``, section "Testbench notes").

- Cover point ``c_rows_finished_together`` is missed, because no test of ``make coverage`` reaches three or more finished P rows of the step engine waiting for their write while the lanes write P again. A group of eight entries finishes at most three short rows, only in the last group of the term at U = 8 or less, after which the term writes no more. Worked through for U = 4 to 8, the count of waiting rows is at most two when a group is written, so the point looks unreachable with this schedule. That reasoning has not been proved, and the point is kept, because a change of the group plan or of the P write could reach it.
