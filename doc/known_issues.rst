Known issues
============

Every open item of the block stands here, one line and a reason each. Tests listed here still run in every ``make test`` and are counted as failed, but do not fail the run.

Failing tests
-------------

- Test ``top_promotion_rate`` fails: a 24-RB job at 64 antennas and 8 layers with every step promoted takes 12,804 cycles against 12,321 in exact mode (3.9% more), and the test allows 1% more. The Gram array delivers the subcarriers of both jobs at the same pace, so the whole loss is in the job's last group, whose base arrives five subcarriers before the last one. A trace of the test gives the following times from the arrival of the job's last subcarrier:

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

  The group's 12 subcarriers leave in order at 24 cycles each once their inverses are known, so the last one cannot leave before 139 + 12 x 24 = 427 cycles even with no step latency and every promoted inverse ready in advance. The 1% of the test leaves 123 cycles on top of the 299 of exact mode, which is 422. The scheduler's own handshakes in this chain take at most about 25 cycles, so no change inside the scheduler meets the test. Meeting it needs a shorter Cholesky latency for the base, a faster step engine, or Cholesky inverses computed ahead of the step result. On the full carrier full promotion costs 0.46% (``make perf``: 122,235 cycles against 121,680 in exact mode).

Missing features
----------------

No feature of the specification is missing from the default build. Every unit, the IDFT with its transform pass and the precoder export included, runs at the top level, and ``.ci/run`` runs the formal proofs and ``make coverage`` with the other checks.

Targets not met or not measured
-------------------------------

- A 270-RB adaptive job at 64 antennas and 8 layers takes 176,037 cycles with one DFT-s-OFDM layer and 214,010 with two (``make perf``, design figures), against 119,949 per CP-OFDM slot of 273 RBs. The second layer adds 37,973 cycles, about one point per cycle, but the first adds about 56,600. The rest is close to the fill of the IDFT's four stage buffers and its output buffer (5 x 3,240 cycles), which is a reading of the figures and has not been measured.
- Adaptive mode with every step promoted is to run no slower than exact mode. On the full carrier it takes 122,235 cycles alone against 121,680 (0.46% more) and 120,166 cycles per slot for two slots back to back against 119,613 (0.46% more), so ``make perf`` fails on both comparisons, and a 24-RB job takes 3.9% longer (``top_promotion_rate``, listed above). The other lines of ``make perf`` pass.
- The ``make perf`` figures are from seed 1, on the RTL with the banked storage of the step engine. ``make perf`` has not been run since the write manager's event order, the read manager's ID hold after a final beat without ``RLAST``, the packer's limit of 16 layers and the shared grant module went in. The first three act only on jobs with write errors, a broken ``RLAST`` or a layer count outside 1 to 16, none of which ``make perf`` runs, and the grant module left the cycle count of every job unchanged in the tests run before and after it, so the figures are expected to hold, but they have not been measured again. Each job's inputs are drawn when the job is built, after the earlier jobs have run, so a change of timing gives later jobs other channels, and the jobs of target 1 now promote 317 and 309 steps where they promoted 0 and 290 before. The exact jobs take the same cycles as before, and the 16-layer adaptive job, on the same inputs, 796 fewer. At seeds 2 and 3 full promotion is 1.18% slower and 0.09% faster than exact mode alone, and 0.14% and 0.37% slower in two slots, so the full-promotion comparison of ``make perf`` varies with the seed by more than the margin it tests.
- The full-size design meets 3,125 ps at the slow corner by the synthesis estimate with 102 ps to spare (``make synth``), but four units miss the clock on the unbuffered netlist, by up to 12,270 ps in the IDFT behind an inverter that drives 327 loads unbuffered. The full design has not been laid out. The section below gives the figures per unit.
- No netlist of the whole IDFT is proved equal to its RTL. Split into parts synthesized alone, each of its four stages, its output unit and its frame buffers is proved equal to the RTL wherever the RTL is defined (``make equiv EQ_UNIT=kt_idft_stage EQ_F=syn/kt_idft_flat.f EQ_PARAMS=STAGE=n EQ_GOLDEN_X=dont_care``, and ``EQ_UNIT=kt_idft_out`` and ``kt_idft_banks`` alike), and the logic around them with the full claim and those parts as black boxes (``EQ_UNIT=kt_idft_flat EQ_BOXES="kt_idft_stage kt_idft_out" EQ_RESET="rst_n: 0"``). Two unknown values of the references keep the parts from the full claim. The RAM wrapper reads past the 26th row of a bank of 128-word macros (``kt_ram_sp.sv``), which a stage never reaches and the output unit reaches only for a length index that its checker refuses. The stage's rounding takes its half bit by an index that passes the 46-bit sum for a shift of 0 or 47 and up, where every shift in use lies between 19 and 28. Taking the half bit by a shift removes that read, and padding the wrapper's row select to 32 rows removes the other, and with both the four stages and the output unit pass the full claim on a copy of the tree. Neither change is made, because both change the netlists of laid-out units. With the full claim on the RTL as it stands, stage 0 ended undecided after 910 s and the output unit after 1,747 s. The routed packer, scheduler, ingress and Cholesky core are proved equal to their RTL only where the RTL is defined, and their full proofs ended without an answer after 2,638 s, 1,200 s, 1,500 s and 1,500 s (section "Layout of the units").
- Unit layouts (``make pnr``) are not complete. Every unit but the small-matrix engine, twelve in all, routes on the RTL of this release with no rule error and no negative setup or hold slack at either corner. The small-matrix engine routes with no rule error and meets setup at both corners and hold at WC, but misses hold at BC by 4.2 ps (TNS -11.7 ps, section "Layout of the units"). Five routed netlists are proved equal to their RTL on the current RTL (the demapper lane, the registers with the job queue, the write and read managers, and the precoder), and the packer, the scheduler, the ingress and the Cholesky core only where their RTL is defined. The synthesized netlist of the top with the Gram array at 64 lanes passes the X-start check and ``top_smoke`` (``make netlist-xstart``, ``make netlist-test``). It is synthesized with every module kept, because the flat synthesis ran out of memory at 13.3 GB. The section "Layout of the units" below gives the figures.

Coverage and mutants
--------------------

``make coverage`` in the clean-clone ``.ci/run`` on this release's RTL measured 98.9% of the RTL's lines (6,892 of 6,969) and 98.6% of its branches (2,165 of 2,196), above the 90% asked for, and hit 160 of the 161 cover points of the checkers. The missed point, ``c_rows_finished_together`` of the step engine, is listed below. Coverage took 1,888 s of wall time and 7,009 s of CPU in that run, with the design's files of the optimized Verilator builds compiled at -O1. The four cover points missed and the unit test that failed in an earlier run were dealt with as follows:

- The unit test ``dfts_pass`` failed under Verilator, with wrong rho_bar and LLR scales from cycle 94 on. The RTL was not at fault. The testbench lowered the tap's valid after a beat and raised it again for the next beat in the same time step, both with nonblocking assignments from one suspended process. The Verilator release in use (5.052) keeps the first of two such writes, where the language keeps the last, so every beat that followed another without a gap was hidden and the sums of mu missed most of their terms. The testbench now writes each driven signal at most once per clock edge. Its comparisons use ``!==`` and it reports unknown handshakes and fields, so no unknown value passes a check in the four-state run, and it fails on any error (before, it failed only past 20 errors). It passes in both simulators, and ``make coverage COV_TESTS="dfts_pass prec_tap"`` hits ``c_beat_stalled``, and ``top_dfts_backpressure`` reaches it at the top level (55,878 cycles in the coverage build of the top-level testbench, run alone at seed 1).
- The new unit test ``prec_tap`` hits ``c_buffer_full``, ``c_link_held_by_tap`` and ``c_drop_behind_inverse`` of the channel tap in the same run, with every line and branch of the tap. No top-level test reaches the three, and the first two cannot be reached from the ports. A channel stays in the tap buffer only while its subcarrier is between the two taps, where the window and the Gram array hold about 70 subcarriers, so at 64 antennas no more than seven channels (224 beats) wait there. ``top_precoder_backpressure`` stops the write port for 300 to 3,000 cycles at a time and ``top_precoder_abort`` for 12,000 cycles around an abort, and the buffer peaks at 192 and 200 of its 256 beats, with the link never held by the tap.
- Cover point ``c_rows_finished_together`` is missed: no test of the coverage run (``.ci/run``, every unit and top-level test) reaches three or more finished P rows waiting for their write while the lanes write P again. The P rows of a term are written one per cycle from the cycle after they finish, and a group of eight entries finishes at most three short rows, only in the last group of the term at U = 8 or less, after which the term writes no more. Worked through by hand for U = 4 to 8, the count of waiting rows is at most two when a group is written, so the point looks unreachable with this schedule. That reasoning has not been proved, and the point is kept, because a change of the group plan or of the P write could reach it.
- Cover point ``c_drop_behind_inverse`` of the channel tap is not reached at the top level. ``top_precoder_abort`` aborts an export job while the write port is stopped and the channels of four or five of its RBs wait in the tap buffer, with the next export job right behind it. Once the port opens, the tap drops those channels at one per 33 cycles, and the key of the next job's first inverse arrives too late to be seen behind any of them. In the 12 aborts of seeds 1 and 2 it arrived during the last drop once (14 cycles before its end), in the cycle the last drop ended or one cycle later five times, and 32 to 327 cycles later in the other six, where the next job has more antennas, layers or an approximate mode. That the key so often arrives exactly as the last drop ends suggests that the next inverse waits for the drops, which would leave the cover point unreachable from the ports. The timing figures come from a monitor of the cover conditions that was bound to the tap for these four-state runs and is not committed. The coverage build counts no hit of the point in ``top_precoder_abort`` at seed 1 either.

``make formal`` passes its 22 tasks and runs in ``.ci/run``. Seven of them are new: bounded proofs of the read manager's burst table (depth 16) and of the scheduler's reassembly (depths 22 to 33), with the properties and depths in ``doc/design.rst``. Their limits:

- The scheduler proofs are bounded and split by environment. With every choice free the proof reaches depth 22, which holds no promoted retirement. Promotion is proved only for approximate-mode jobs of one layer with request links that never stall, retirement after an abort is covered and not asserted, and progress is proved only for exact-mode jobs without aborts, with the engines and the SME answering within 2 cycles. No unbounded proof of either unit closed (``abc pdr`` ran for minutes past depth 24 without a result).
- ``sched:progress`` takes about 400 s of CPU, above the five minutes aimed at for one task.
- ``a_retire_once`` has not been shown to fail by a planted fault. The new concurrent assertions in the checkers were shown to fail only through their twins in the formal harnesses, not in simulation.
- ``kt_bp_sched_chk.a_retire_gap`` allows 1,024 cycles between retirements, and the tight bound of 26 cycles holds only in the proof. The check that the X rows come from the subcarrier's own inverse exists only in the proof, because it needs the row tags.
- The read manager's proof leaves out wrong RLAST, changes of ``TIMEOUT``, the contents of error events and the port timeout, and ``kt_dma_rd_chk`` does not judge bursts in flight when ``TIMEOUT`` changes. The scheduler proofs leave out matrix and Y values, the information words, rows above 8 layers, the transform-pass hold and resets after the first.
- The proof found that the scheduler's feed sends a freed slot's stale rows again when the other slots hold fewer than the four rows of its FIFO. No shipped build can reach it, and ``kt_bp_sched`` now refuses such sizes at elaboration. Likewise ``kt_dma_rd`` with data below 128 bits would make a burst of zero beats at a 4 KB boundary, because the page's beat count does not fit its 9-bit count. The design uses 512 and 1,024 bits only, and that limit has no elaboration check.

Each exclusion of ``dv/coverage/exclusions.txt`` names the text of its first line, and of its last line for a range, and ``make coverage`` fails when the source no longer reads so there.

Three cover points were missed in the previous run, and each is now dealt with:

- ``c_w_before_aw`` is reached in ``dma_wr``, in a phase where the memory takes W beats before their address and withholds ``AWREADY`` on most cycles. ``top_abort_backpressure`` now lets the memory take write data ahead of the address as well (27 bursts at seed 1), and whether that reaches the cover point at the top level has not been measured.
- ``c_fifo_full`` of the precoder's output buffer is reached by the group ``backlog`` of ``precoder``, whose output is held back for 500 of every 600 cycles.
- ``c_saturated_output`` of the reciprocal is now the assertion ``a_output_not_clamped``, because the clamp never acts on a normalized input. The largest result is 2^18 - 4, at an input of 2^17, and ``common_recip`` drives every normalized input.

``make mutants`` (MUTANT_JOBS=4, in ``.ci/run`` beside the other steps) applied the 68 deliberate test bugs of ``dv/mutants/mutants.tsv`` and killed 59, in 1,287 s with the proofs. Of the nine survivors, six are proved equivalent, two are waived as equivalent by reasoning, and ``m74`` is open. After the mutants, ``make mutants`` runs the proofs of ``dv/mutants/equiv.tsv`` (alone as ``make mutants-equiv``, the longest 384 s for ``m20``), which use the equivalence passes of Yosys on the changed module, flattened with everything below it. Cells of the design and the mutant with the same inputs are merged before SAT is run, so only the logic behind the changed line is proved, and RAMs are merged as whole cells. Each proof shows that the paired signals of the design and the mutant, once equal for two cycles, stay equal, and it takes their equality after reset as given. They include ``m32``, which ``precoder`` kills, as a control whose proof must fail, and it fails at 4 of 5,095 points.

- Mutant ``m20`` is proved equivalent: the changed comparison differs only at a pivot of exactly 16 bits, where both forms give a shift of zero. ``make mutants-equiv`` proves ``kt_chol_factor`` with the mutant equal to the design. After the merge, the three bits of the shift are the only points left to SAT.
- Mutant ``m30`` is proved equivalent: the wrong reset value of the packer's request-shown flag lasts into the first cycle after reset only. In that cycle the request register is empty by its own reset, and the flag only keeps a held request up, so ``wr.req_valid`` is unchanged, and from the next edge on the flag follows the same logic as in the design. ``make mutants-equiv`` proves ``kt_pack`` with the mutant equal to the design. The flag (``req_shown_q``) is left unpaired in the table, because it differs from the design's flag in that first cycle, and ``wr.req_valid`` is the only point left to SAT.
- Mutant ``m34`` is proved equivalent: it widens the cast of the layer count from 6 to 7 bits in an unsigned comparison with a 6-bit index, and zero extension gives the same result at either width. ``make mutants-equiv`` proves ``kt_precoder_out`` with the mutant equal to the design.
- Mutant ``m23`` is waived: it widens the lane array of the demapper's FIFO word from four lanes to six. The two added lanes are never written or read, because the four lanes in use keep their bit positions and the output takes them alone. The wider word moves ``kt_fifo`` from flops to its RAM path, and ``make formal`` proves the same count, ready, valid and word order at the ports of both paths (``fifo:flops``, ``fifo:ram``). The equivalence is shown by reasoning, because the two FIFO paths do not match register for register and the equivalence passes cannot pair them. With the merge, the proof of ``kt_demap`` still fails at the bits of the output's LLR lanes, whose words come from a RAM in the mutant and from flops in the design, and it ended without a result after 6 minutes under a 6 GB memory limit. It is not in ``dv/mutants/equiv.tsv``.
- Mutant ``m50`` is waived: it gives the slot state array of ``kt_sme_step_load`` a third entry that no index reaches, so the design is unchanged. The equivalence proof of the module did not finish within 1,200 s, so the equivalence is shown by reasoning.
- Mutant ``m74`` survives: it indexes the four P line registers of ``kt_sme_step_store`` with three bits of the write index instead of two. ``make test-sme_step`` starts the engine from a random two-state value, and both simulators then take an index past the end of that array modulo its size, so the mutant writes and reads exactly the rows that the design does, and no check on the design's signals can tell them apart. ``make lint`` refuses the mutant (Verilator's WIDTHTRUNC on the index), but the mutant run counts failed simulations only. It is neither proved equivalent nor waived.
- Mutant ``m67`` is proved equivalent: the rounding function returns two more bits, which the assignment drops (``dv/mutants/equiv.tsv``).
- Mutant ``m69`` is proved equivalent: the carry-save helper builds a third word that its return value drops (``dv/mutants/equiv.tsv``).
- Mutant ``m70`` is proved equivalent: a wider cast of one term of the upper half sum gives the same value (``dv/mutants/equiv.tsv``).

Three survivors of the previous run are now killed. ``m01`` fails ``a_sum_token_issued`` in ``gram``, because a token left in the array's pipeline from its random start state leaves without having been issued. ``m03`` fails ``chol_fourstate``, which runs the ``chol_small`` configuration in the four-state simulator from reset alone. Its select reaches one bit past the context number and reads an unknown bit, which the random two-state start of the other Cholesky tests reads as zero. ``m26`` fails ``a_chan_read_in_tile`` in ``ingress``, because its extra read is for a layer pair past the tile.

Rows ``m17`` and ``m22`` have left the table, because the Cholesky MAC lines that they changed were rewritten when the multiplier was split into three slices and the accumulation became carry-save. Rows ``m05``, ``m08`` and ``m15`` follow their lines into ``kt_sched_feed.sv``, where the split of the scheduler renamed the signals and kept the logic, and row ``m24`` follows its line into ``kt_dma_port_timeout``, so it plants its fault in the read and the write manager at once while only ``dma_rd`` runs against it. Row ``m14`` follows its line into ``kt_grant.sv``, the grant that ``kt_rd_arb`` and ``kt_dfts_mux`` share, so it plants its fault in both while only ``dma_fetch`` runs against it. Row ``m02`` has left the table, because the occupancy line that it changed was replaced by one count per output side of the shared-array engine, and rows ``m41`` to ``m70`` were drawn for that engine by ``dv/mutants/draw.py`` before any run. When the step engine was split into modules and its matrices moved into RAM banks, rows ``m41``, ``m42``, ``m57``, ``m58``, ``m60`` and ``m61`` left the table with their lines, rows ``m49``, ``m51`` and ``m64`` followed their lines into ``kt_sme_step_out.sv``, and rows ``m71`` to ``m78`` were drawn from the new step modules before any run. Seven kills rest on checker assertions alone and not on output data: ``m01`` (``a_sum_token_issued``), ``m44`` (``a_test_for_busy_buffer``), ``m45`` (``a_norm_sum_from_group``) and ``m47`` (``a_pass_write_from_read``), whose spurious valid right after reset is overwritten before any request uses it, ``m26`` (``a_chan_read_in_tile``, because the extra read fills layers that the output sets to zero), ``m35`` (``a_write_has_source`` in the store checker, because the stray store writes seen in ``sched`` rewrite the same row) and ``m39`` (``a_core_choice``, because the reversed rotation still serves every request).

Setup slack of the synthesized netlist
--------------------------------------

``make synth`` on the full-size default build, with every unit including the IDFT, the transform pass, the precoder export and its taps, and the small-matrix engine with equalization and steps on one array, gives 4,848,727 cells (833,627 registers) and 1.05 mm^2 of cell and macro area. By the synthesis estimate, which counts wires, the clock tree and the buffers that layout adds, it meets 3,125 ps at the slow corner with 102 ps to spare. The run took 14.8 minutes and 17.6 GB of memory on this machine, on the RTL of this release. Timed on the netlist itself with ideal clocks and unbuffered nets, four units miss the clock, and every other unit and the ports meet it:

.. list-table::
   :header-rows: 1

   * - Unit
     - Netlist slack
     - Worst path and cause
   * - ``g_idft``
     - -12,270.1 ps
     - From the transform's token register (``u_idft.token[67]``) into the shift select of the first stage's banks. One inverter of the smallest size drives 327 loads (1,713 fF) unbuffered, and its output takes 11 ns to switch. Synthesis reports seven such nets and leaves their buffers to layout.
   * - ``u_bp_sched``
     - -2,220.0 ps
     - Not in the ten worst paths of the report, which all lie in the IDFT. Synthesized alone, the scheduler misses by 2,180.3 ps because one window write address drives the address pins of all 150 window macros unbuffered.
   * - ``g_precoder``
     - -387.0 ps
     - Not in the ten worst paths of the report.
   * - ``u_sme``
     - -89.3 ps
     - Not in the ten worst paths of the report. Synthesized alone, the engine misses by 149.4 ps in the first product of the gain (below).
   * - ``u_chol``, ``u_demap``, ``u_gram``, ``u_pack``
     - +33.8, +67.6, +142.2 and +221.0 ps
     -
   * - DMA, ingress, registers, job queue, tile fetch, ports
     - +700.1 ps or more
     -

The misses are set by fan-out on unbuffered nets and by ripple chains that the estimate accepts, which layout buffers and resizes. The unit layouts below meet the clock at the slow corner with 10.7 ps or more on every routed unit, among them the IDFT (+334.2 ps), the scheduler (+938.8 ps) and the precoder (+665.2 ps). The full design has not been laid out. The previous full-size run, with the step engine beside the equalization engine and the 21-bit IDFT, gave 5.13 million cells, 32 ps of estimate margin and netlist misses of -77.9 ps in the precoder, -46.6 ps in the demapper, -32.2 ps in the IDFT and -2.7 ps in the Cholesky engine. The ten worst paths of this run were listed by ``make synth`` itself, and ``make synth-paths`` was not run on the full netlist.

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
   * - Demapper, ``make synth TOP=kt_demap_flat RTL_F=syn/kt_demap_flat.f``
     - +150.3 ps
     - +228 ps
     - Partial products of a lane.

The estimate, not the netlist figure, decides how synthesis builds a path. Wherever its estimate still meets the clock it builds the smallest adder, a ripple chain, so the netlist figures are set by chains that the estimate accepts, and they move by 100 ps or more from run to run. In the step engine every rounding is now split into a stage that shifts and saturates and a stage that adds the rounding bit, P is added in two halves, operand selects are registered ahead of the multipliers, and every operand bit of a multiplier drives one multiplier. Over the seven unit runs of the step engine while these changes went in, the netlist figure went from -378.8 ps to +83.5 ps. The estimate ranged from +22 to +130 ps between runs that differed only in register copies, and in one of them the latest estimated path was the write of P into its 57 kbit of flops, at +28 ps. Each half of each P buffer is now written from a register copy of its own, and the last run has +106 ps. The small-matrix engine's lanes register two copies of their operands, and its Y RAM address needs no adder. The demapper's input register and the gain operands of the small-matrix engine load on every cycle, so the handshake from the unit before no longer enables several hundred flops. The demapper was not synthesized alone before this change. The Gram array registers each beat of its link before writing it into its 115 kbit of operand banks, for the same reason, and its level-5 adder takes its four inputs as two pairs. Its estimate went from +118 ps to +3 ps with the first change alone, on the level-5 adder that it did not touch, and to +52 ps with both.

The Cholesky core no longer has such chains. Every wide product of its lanes and tails is split in both operands, so that no partial product has an operand wider than 17 bits (13 x 13 in the lanes, 17 x 9 in the factorization tail and 16 x 12 in the substitution tail), and each multiplier reads operand registers of its own: a copy of both MAC operands per complex partial product, four copies of r 2^k per lane, and a stage of copies of the reciprocal square root in the factorization tail. The pivot test and the normalization now share the first stage of the factorization tail, so both tail latencies and ``make test-chol_rate`` (20.7 and 70.9 cycles per inverse) are unchanged. Before these changes the same unit run gave -293.5 ps and +6 ps. The unit's area grows from 49,591 to 53,044 um^2 and its registers from 41,190 to 45,500. The worst netlist path now lies inside the shared reciprocal square root (``u_factor.u_rsqrt``), and the split products follow at +189.8 ps. A build of the same text with another seed of the synthesis order, run by hand outside make, gave +150.3 ps and +316 ps.


Layout of the units
-------------------

Each unit is synthesized alone and laid out by the stock flow with ``syn/config.mk`` and ``syn/constraints.sdc`` at 3,125 ps, and timed after routing on the extracted wires at the slow (WC) and fast (BC) ASAP7 corners. Every unit is run by ``make pnr PNR_UNITS=<unit>``, with the Gram array at 64 lanes and the Cholesky core with three contexts (``PNR_PARAMS_<unit>`` in the Makefile). The cell count leaves out taps and fill. A routed unit has every signal net with a wire, and the router's rule and antenna counts are zero.

Every row comes from the RTL of this release. The ingress was laid out again with ``JOBS=8`` on an otherwise idle machine in about 10 minutes, after its wrapper was given the tile link's ``upper`` input. The Cholesky core took 18.6 minutes and 5.3 GB with ``JOBS=4``, and the IDFT 22.1 minutes and 5.8 GB, with the column placement of ``syn/macro_columns.tcl`` on a die of 540 x 540 um. The Gram array was laid out on the RTL with its changes, alone on a machine that ran only ``.ci/run`` beside it, with ``JOBS=2``, in about 30 minutes. The machine had a load average of 40 to 60 while the scheduler and the control were laid out.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (macros)
     - Routing
     - Setup slack and TNS, WC / BC
     - Hold slack and TNS, WC / BC
   * - ``kt_demap_lane``
     - 24,327 (0)
     - 28,559 nets, 0 open, 0 rule errors
     - +738.4 / +1,633.4 ps, TNS 0 / 0
     - +52.5 / +20.4 ps, TNS 0 / 0
   * - ``kt_chol_core`` (three contexts)
     - 334,477 (40)
     - 391,021 nets, 0 open, 0 rule errors
     - +860.2 / +1,703.4 ps, TNS 0 / 0
     - +11.7 / +14.9 ps, TNS 0 / 0
   * - ``kt_sme_flat`` (equalization and steps on one array), not met
     - 1,178,117 (55)
     - 1,247,286 nets, 0 open, 0 rule errors
     - +309.4 / +1,119.6 ps, TNS 0 / 0
     - +38.1 / -4.2 ps, TNS 0 / -11.7 ps
   * - ``kt_pack_flat``
     - 87,899 (96)
     - 97,140 nets, 0 open, 0 rule errors
     - +10.7 / +1,305.4 ps, TNS 0 / 0
     - +15.5 / +15.2 ps, TNS 0 / 0
   * - ``kt_dma_wr_flat``
     - 14,636 (0)
     - 15,329 nets, 0 open, 0 rule errors
     - +1,852.5 / +2,164.9 ps, TNS 0 / 0
     - +12.3 / +34.2 ps, TNS 0 / 0
   * - ``kt_dfts_pass_flat`` (with its IDFT)
     - 384,024 (283)
     - 448,209 nets, 0 open, 0 rule errors
     - +257.6 / +1,319.4 ps, TNS 0 / 0
     - +1.9 / +13.9 ps, TNS 0 / 0
   * - ``kt_dma_rd_flat`` (1,024-bit data)
     - 19,417 (0)
     - 20,567 nets, 0 open, 0 rule errors
     - +1,796.2 / +2,123.4 ps, TNS 0 / 0
     - +32.0 / +30.5 ps, TNS 0 / 0
   * - ``kt_ctl_flat`` (registers and job queue)
     - 28,566 (0)
     - 29,319 nets, 0 open, 0 rule errors
     - +1,065.8 / +1,495.8 ps, TNS 0 / 0
     - +29.8 / +27.6 ps, TNS 0 / 0
   * - ``kt_bp_sched_flat``
     - 191,428 (200)
     - 205,709 nets, 0 open, 0 rule errors
     - +938.8 / +1,625.7 ps, TNS 0 / 0
     - +27.1 / +24.2 ps, TNS 0 / 0
   * - ``kt_precoder_flat``
     - 184,908 (166)
     - 217,165 nets, 0 open, 0 rule errors
     - +665.2 / +1,601.1 ps, TNS 0 / 0
     - +25.9 / +9.1 ps, TNS 0 / 0
   * - ``kt_ingress_flat``
     - 290,101 (36)
     - 301,002 nets, 0 open, 0 rule errors
     - +1,387.8 / +1,627.8 ps, TNS 0 / 0
     - +32.2 / +13.8 ps, TNS 0 / 0
   * - ``kt_idft_flat``
     - 336,025 (260)
     - 396,244 nets, 0 open, 0 rule errors
     - +334.2 / +1,367.0 ps, TNS 0 / 0
     - +40.4 / +13.7 ps, TNS 0 / 0
   * - ``kt_gram_flat`` (64 lanes)
     - 760,698 (20)
     - 803,410 nets, 0 open, 0 rule errors
     - +572.0 / +1,866.9 ps, TNS 0 / 0
     - +53.5 / +13.5 ps, TNS 0 / 0

The units that are not finished:

- The scheduler's routing errors came from the 128 x 64 register file, whose M4 power pins begin 24 nm from its edge pins, where wide M4 needs 72 nm. A layout of the window banks alone kept 6,610 rule errors on 128 x 64 macros and routed clean on 64 x 64 ones. The RAM wrapper no longer offers that macro, so the scheduler holds 186 macros of 64 x 64 and 14 of 32 x 46 in a core at 30% utilization (``syn/kt_bp_sched_flat.mk``), about 73,600 um^2 of macros with halos against 45,500 before, because the platform has no larger two-port macro. In the full design the precoder's channel tap FIFO takes 68 macros of 64 x 64 instead of 34 of 128 x 64. The routed scheduler holds 45,043 hold buffers, which have not been looked into. Synthesized alone its netlist misses the clock by 2,180.3 ps before layout, because one window write address drives the address pins of all 150 window macros unbuffered, and the layout buffers it and meets setup.
- The small-matrix engine (``kt_sme_flat``, equalization and steps on the shared array with banked step storage) synthesizes to 1,043,484 cells, 194,994 registers, 55 macros of 32 x 46 and 154,113 um^2 (``make synth TOP=kt_sme_flat RTL_F=syn/kt_sme_flat.f``). The synthesis estimate meets 3,125 ps with 19 ps to spare, and the netlist misses it by 149.4 ps (TNS -1,356.7 ps) on 34 endpoints, all in the first product and shift of the gain (``u_gain.raw_term1``), which has 115.1 ps of netlist slack when the gain is synthesized alone. The step sequencer's group plan (+76.8 ps) and the initializer's squares (+50.0 ps) meet the clock in the same run. Their earlier misses, -343.4 ps and -128.0 ps, came from the plan's chain from lane to lane, now planned from the group's start, and from the row rotation, conjugates and masks ahead of the squares, now read as stored and taken from registers. The synthesis trades spare time on every path for area down to its estimate margin, so each fix moved the worst netlist path to another adder rather than leaving margin.
- The small-matrix engine is routed with every net wired and no rule or antenna error, but misses hold at BC by 4.2 ps (TNS -11.7 ps) on about six endpoints on the extracted wires (``make pnr PNR_UNITS=kt_sme_flat JOBS=4``, 1,178,117 cells, 55 macros of 32 x 46 and 1,247,286 nets on a die of 600 x 600 um). The worst path runs from the input port ``mat_data[132]`` into the write data of a Y RAM macro, and the others from X RAM entries into their read registers and from a FIFO write pointer into its macro. Setup is met with +309.4 ps at WC and +1,119.6 ps at BC, and hold with +38.1 ps at WC. The hold repair after global routing ended at +14.2 ps on the wires of global routing, and no hold repair runs on the extracted wires. The clock tree is built with ``-max_skew 40`` (``syn/kt_sme_flat.mk``) and reaches its 195,099 sinks between 608 and 644 ps at WC and between 373 and 418 ps at BC on the placement, against 507 to 963 ps at WC for the tree built without a limit. The run took 82 minutes with ``JOBS=4`` and 15.8 GB at its peak, in detailed routing. A hold margin for the repairs, as the packer has, has not been tried.
- The transform pass holds 260 RAM macros of 128 x 64 and 23 register files of 32 x 46, each with its signal pins along one edge. The macro placer packed them about 2 um apart over the whole die, 220 of the 230 pairs of neighbouring macros had a pin edge facing that gap, and global routing stopped on congestion (22,940 overflowing edges). A global route of that placement alone left every overflowing gcell within 3 um of a macro, most of them on M6 and M7. ``syn/macro_columns.tcl`` now places the macros in columns whose pin edges face channels of standard cells (13 columns of 23 and 7 channels of 42.3 um on the same 540 x 540 um die), and the unit routes in 28.5 minutes and 6.1 GB. Its layout holds 29,792 hold buffers, which have not been looked into, and its hold slack at the slow corner is 1.9 ps. Its worst setup path at WC runs from the fence tag of the pass into the read slot's filled flags through about 40 hold buffers.

The IDFT's ``make pnr`` run stopped at fill insertion when the disk was full, and the flow was then run again in full on the netlist of that run's synthesis, with the same settings. The flow keeps the database of every stage, some 8 GB for a unit of 300,000 cells, so the layout of every unit needs about 50 GB of disk.

The packer misses hold at the slow corner by 4.6 ps (TNS -6.6 ps) without a margin, from a line buffer macro's read data through one cell into a FIFO register whose clock arrives about 240 ps later (``make pnr PNR_UNITS=kt_pack_flat`` with the margin removed, 87,855 cells, setup +234.4 / +1,414.5 ps). ``syn/kt_pack_flat.mk`` therefore sets a hold margin of 20 ps for the repair, with that reason, and the table gives the layout with that margin. The other units were laid out without it.

We time the ports after clock tree synthesis with the budgets of ``syn/constraints.sdc`` moved by the earliest clock arrival at the unit's own registers (``syn/port_budget.tcl``). Each port meets a register of a neighbouring unit on the same clock tree, and without the move every input misses hold by the whole insertion delay. At 64 lanes the Gram array missed hold by 457 ps on its inputs on the ideal-clock budgets, and the repair had inserted 74,815 delay buffers before the run was stopped. The move is the earliest arrival over both corners, so the input hold check and the output setup check are pessimistic. The input setup check is optimistic by the spread of the insertion delay between the corners and across the unit's registers. The small-matrix engine counts its budgets from the arrival at its earliest register clock pin in each corner instead (``PORT_BUDGET_PER_CORNER=1`` in ``syn/kt_sme_flat.mk``), because its tree is about 235 ps slower at WC than at BC and every input would miss hold at WC by that much.

The equivalence check (its target is in ``tools/README.rst``), with ``EQ_NETLIST`` set to the routed ``6_final.v``, proves five routed units equal to their RTL. The precoder was laid out again on the RTL of this release for the proof, and its layout matches its row above figure for figure, as does that of the scheduler. The rows of the read and write managers and of the packer are the layouts whose netlists were checked.

- ``EQ_UNIT=kt_demap_lane``, with registers starting from any state, because the lane has no reset.
- ``EQ_UNIT=kt_ctl_flat``, with ``EQ_RESET="rst_n: 0"``, from a reset of two cycles, on the RTL of this release. Its reference no longer holds an unknown constant, because the producer index is now written under one enable with a two-way data select.
- ``EQ_UNIT=kt_dma_wr_flat``, with the same reset, in 10 s on its 720 output bits. The write manager was laid out again on the RTL of this release for the proof (the row above). Its split registers and error details are written under one enable with a two-way data select, so its reference holds unknown constants (finding ``x Const``) only in the skid buffer, at ``skid_valid`` and ``out_data``. Each is the default input of a two-way select whose result a hold multiplexer loads only when one of the same two selects is set, so it is never loaded, but the proof lets it take any value. The skid buffer was left as it is, because every unit uses it.
- ``EQ_UNIT=kt_dma_rd_flat``, with the same reset, on its 1,179 output bits. The read manager was laid out again for the proof on the RTL of this release, which keeps a burst's ID after a final beat without ``RLAST`` (the row above). Its reference holds unknown constants of the same form in the request split registers and in the error code and detail of each of the 16 IDs.
- ``EQ_UNIT=kt_precoder_flat``, with the same reset, in 208 s on its 540 output bits and the 5,892 pins of its 166 RAM macros. Its reference reads an unknown value past the single row of the H and X slot RAMs and of the output FIFO's RAM. Every read sets the row register to 0, so only its power-up value can select the missing row.

The packer, the scheduler, the ingress and the Cholesky core are proved only where their RTL is defined. With the reference's unknown values taken as don't care (``EQ_GOLDEN_X=dont_care``) the routed packer passes in 85 s (668 output bits, 7,872 macro pins), the routed scheduler in 94 s (3,613 output bits, 28,268 macro pins) and the routed ingress with 11,533 compare points. With the full claim the packer's proof ended without an answer after 2,638 s of a 3,000 s budget (``EQ_BUDGET=3000``, 4,663 s of processor time at a load average of about 20), with no relation found between its registers and 382 registers of the reference without a partner, the scheduler's after its budget of 1,200 s and the ingress's after 1,500 s. The Cholesky core (three contexts) was laid out again on the RTL of this release for the proof, with the figures of its row, and its routed netlist passes with unknown values as don't care (``make equiv EQ_UNIT=kt_chol_core EQ_NETLIST=<routed netlist> EQ_RESET="rst_n: 0" EQ_GOLDEN_X=dont_care``, 15 minutes with its synthesis). With the full claim it ended undecided after its budget of 1,500 s, with 40,128 compare points open and 2,515 registers of the reference without a partner. Its reference reads unknown values from the read data of its A, L, M and X RAMs and at an index, a constant and a memory read that have not been traced. None of the four is signed off.

- The packer's reference reads an unknown value past the ninth row of each of its eight gather banks, which hold 1,152 words on nine macros of 128 words, and past the single row of the RAMs of its two line queues. The line queues take the read data only in the cycle after a read, so that value is never loaded. The gather banks are never read past their end, because a group holds 1 to 16 layers and so at most 1,152 words per bank. A context of 17 to 31 layers is gathered as 16 layers and one of 0 layers has no group, which ``make test-pack`` drives and ``a_group_layers`` asserts. The reference still holds that read, because the 4-bit row register can select rows 9 to 15, so the proof has to show that no address reaches them, and on this RTL it still ended without an answer.
- The scheduler's reference reads unknown values past the 15 rows of its window banks, past the end of the reader list of the window read ports and past the single row of the step rows FIFO. They have not been followed further.
- The layout wrapper of the ingress (``syn/kt_ingress_flat.sv``) left ``upper`` of its tile link undriven, so an earlier layout and proof did not cover the second half of a two-bank tile. The wrapper now drives it from a port of its own, and the ingress was laid out again (the row above). Its routed netlist passes with unknown values as don't care (11,533 compare points, under 5 minutes), and with the full claim the proof ended without an answer when its wall budget of 1,500 s ran out beside a ``.ci/run``. Its reference reads unknown values from the read data of its 12 channel and sample banks, from ``chan0_tile`` and ``smp0_tile``, and at six reads past the end of an array in the ingress, which have not been traced.

The routed netlists of the Gram array, the IDFT, the transform pass and the small-matrix engine have not been checked. The IDFT's parts are checked on netlists synthesized alone ("Targets not met or not measured").

``make netlist`` synthesizes the default build with the Gram array at 64 lanes, the smallest that it accepts, with every module kept with its own ports: 4,833,789 cells, 810,948 registers and 1.03 mm^2, in 16.8 minutes and 5.2 GB. ``make netlist-xstart`` starts that netlist from unknown state, and every control output is known through reset and the 80 cycles checked (49 s, 7.4 GB). ``make netlist-test`` runs ``top_smoke`` on it, bit-exact at the ports in 1,169 cycles as on the RTL (149 s, 8.4 GB, about 12 cycles per second). Their limits:

- Nothing is optimised across module borders, so the cell count and the synthesis estimate of the netlist (91 ps short of 3,125 ps, with no path across a border timed) are not those of a flat build. The flat build ran out of memory at 13.3 GB after 18 minutes. Most of that memory goes into the Gram array's operand banks, which synthesis builds as memories. Built as plain registers, the Gram array alone took 1.8 GB where it had run out of 2.5 GB, but a flat top in that form has not been built.
- Synthesis made 2,914 register bits constant. Those that no reset sets are taken to power up at that constant, so the netlist X-start check does not see them start unknown. The RTL X-start check (``make test-top_xstart``) starts them unknown and passes.
- Only ``top_smoke`` at seed 1 has run on the netlist. The netlist build of the top testbench has no RE monitor and no bound checkers, so it checks the ports only, not the equalized symbols, the RE count per job or the error bound. The full-size netlist has not been simulated.

Weaknesses
----------

- ``.ci/run`` has been run on 8 cores only. It needs about 13,700 s of CPU (13,718 s in its last clean-clone run, each step's figure on its line in ``build/ci``), so on a 2-core machine it would take about 114 minutes by that figure, just under the 120 minutes that CI allows, and a 2-core run has not been tried. The 8-core run took 1,894 s, past the half hour aimed at. Further cuts that were found and not made: the testbench's large checking tasks are inlined into every test process (52 MB of C++ compiled in two Verilator builds), the four-state simulator compiles the top-level testbench again for every top-level test (about 10 s of CPU each), and the top_min coverage build compiles at -O0 for three short runs (about 365 s of CPU). In CI the Verilator smoke test runs on the coverage build of the top-level testbench, so a broken coverage build fails both steps.
- Approximate mode at 64 antennas and 8 layers stays near -20 dB with K = 1, because ||R||_F^2 of both initializers is near one on independent channels there, and several subcarriers are promoted (``approximate_report`` in ``top_accuracy_modes``).
- The error bound of a passing step is tight where b dominates. Over 600 random steps of ``model_selftest`` the worst equalized vector reaches 0.999 of the bound, and 0.973 on the design in ``top_bound`` (steps at one or two layers, where the residual meets b), so a design that rounds one step differently can exceed it.
- The quantization term of the step's error bound is computed per subcarrier and symbol by the bit-true model from the step's own roundings, because the rounding of the iterates grows with the condition number of A' and no fixed term bounds it. A fixed term of 2^-11 U ||x|| + 2^-12 sqrt(U) in its place is exceeded at 40 dB between layers (1.037 of it in ``make test-top_bound``). The bound monitor therefore checks the design against the specification's roundings of the same step, and a design that rounds a step differently fails the bit-exact comparison first.
- A ``FAILED`` base cannot be produced from the ports (see the design review), so steps from a zero base are checked in ``model_selftest`` and the unit tests only.
- The robustness share of target 3 takes a step as over the bound from a double-precision base inverse, while the design steps from an 18-bit one. Steps within that rounding of tau can go either way, which the 99% share allows.
- In ``adaptive_accuracy`` at 3% delay spread every non-base step exceeds tau = 2^-5 in the float model as well, so the -30 dB figure there rests on promotion. The jobs at 1% delay spread carry steps that pass.
- ``make perf`` draws channels with taps up to 40 samples of a 4096-point symbol (1%), so target 1 is measured at the promotion load of that delay spread, 566 and 535 of the 3,003 steps of a slot. ``top_promotion_rate`` compares full promotion with exact mode within 1%, because the two runs see different channel data.
- Equalization and steps share one array of 64 complex MACs (``kt_sme_top``), which the two streams take in turn when both want it, so each waits at most one cycle (asserted in ``kt_sme_top_chk``). The gain keeps its own products (t_i X_ii, W_m s and g W_m s in two halves) and the reciprocal its Newton step, against the specification's one array for every product of the engine. On the array they would take at least 3U/16 more issues per subcarrier, and above 8 layers equalization alone issues in every cycle (``make test-sme``: 36 and 48 cycles per subcarrier at U = 12 and 16, equal to its issue count), so the engine would miss its 48 cycles at U = 16. ``doc/design.rst`` gives the count. The initializers of approximate mode keep their own multipliers as well. The timing of the operand selection in front of the array and of the eight-term group sum of the norm has not been checked by synthesis.
- The step matrices sit behind the RAM wrapper ``kt_ram_1r1w``: A', conj(Z), R' and conj(W) in eight banks of half rows, P and the upper triangle of A' in 16 skewed banks, and the base rows in one RAM. At the wrapper's threshold of 4,096 bits every bank but the base-row RAM (9,216 bits) is built from flops, because the banks hold 576 to 2,304 bits and the platform's smallest two-port macro is 32 x 46, so macros would take about 330 mostly empty instances. The banks remove the row and column selects of the former flop arrays, not the flops, and the engine keeps 194,962 registers (``make synth TOP=kt_sme_flat RTL_F=syn/kt_sme_flat.f``). The line registers of R' and P and the bypass of R' add about 11.8 kbit of flops. The engine holds two requests at a time and adds no further subcarriers in flight.
- The step engine reads columns of Hermitian matrices as conjugated rows, so it needs A' with a real diagonal and base rows that are Hermitian entry for entry. ``a_req_diagonal_real`` and ``a_base_hermitian`` of ``kt_sme_step_chk`` hold in every test run, and ``doc/interface.rst`` does not state this on the step link. The new assertions of the step checker and of ``kt_sme_step_bank_chk`` have not been shown to fail by a planted fault, and their cover points have not been measured.
- At 16 layers adaptive mode is bound by the small-matrix engine: 129.1 cycles per subcarrier at (64, 16) against the Gram array's 82, and 24.5 at (64, 8) against 33 (``make test-sme_step``, both streams busy). Approximate mode takes 63.0, 62.9 and 66.1 cycles per subcarrier at (64, 8) for K = 1, 2 and 3, and 134.9, 179.6 and 229.8 at (64, 16), bound by the step intake and the initializer rather than by the array.
- ``make test-sched_sme`` runs the scheduler against the small-matrix engine (``kt_sme_top``) at 64 antennas and 8 and 16 layers in every mode, with steps, promotions and every RE beat bit-exact against the model, the RE sink held off and backpressured, and aborts. It finds no wait cycle. Its Cholesky side is a responder that returns the bit-true model's inverse after 15U to 25U cycles, not ``kt_chol``, and the transform-pass hold and the precoder taps are not exercised in it.
- At 16 layers the scheduler takes 58.0 cycles per subcarrier in exact mode beside the engine's 48 (``make test-sched_sme``, sink always ready, with a Cholesky latency of 4 cycles as well). In that run the engine's link was idle 53% of the time while the Gram link was refused half of the time, so the scheduler's intake sets the rate. The figure equals the 58 window words of a 16-layer subcarrier. The Gram array's 82 cycles hide it at 64 antennas, but at 32 antennas and 16 layers (41 cycles) it would bound exact jobs.
- ``kt_pack.sv`` holds 824 lines, past the size at which the house style splits a module. ``kt_bp_sched.sv``, ``kt_sme.sv`` and ``kt_idft_stage.sv`` are between 685 and 728 lines, and ``kt_sme_step_init.sv`` 601, with their declarations and comments.
- In approximate mode at 40 dB between layers, steps pass only at two layers or at low SNR in ``top_bound``. At four or eight layers and 30 dB every such step is promoted, so the bound is held there on few layers only. The bound monitor assumes that job IDs are unique within a run, which every test keeps.
- The Cholesky engine has 80 complex MACs (five cores of 16 lanes) against the architecture's 32 to 48, and 660 kbit of context storage. Dropping cores alone does not reach that figure. ``make test-chol_rate`` measures 70.9 cycles per 16 x 16 inverse on five cores, about 355 cycles of one core, so three cores would need about 118 cycles against the 82 allowed. A reduction has to fill the lanes better. A lane stands for one row, and a factorization step of column j uses only the U - j lanes on and below the diagonal, so at U = 16 about a third of the lane cycles of the factorization carry a term. Packing two short steps into one pass would need a second read of the L and M RAMs per cycle, a rotator on their words, a tag per lane instead of per step in the tails, and an arbiter that pairs steps whose lane counts fit together. At U of 8 or less, half of the lanes of every core are idle, and two matrices could share a core on the two halves of its lanes. This has not been designed further.
- The scheduler's window takes 534 kbit and its inverse store 147 kbit, against the architecture's 380 and 80, because the upper triangle is not packed.
- The small-matrix engine needs 12 ceil(U/4) output cycles per subcarrier, so four layer-REs per cycle hold only when U is a multiple of 4.
- Ingress manages the channel banks in half-tile pages at 64 antennas above 8 layers, and the exact 16-layer job on 136 RBs is now bound by the write port (16 outstanding bursts with responses 200 cycles after the last beat, 13,510 bursts at one per 13.3 cycles, read from a handshake trace of ``make perf``). That is above the architecture's estimate of about 166,000 cycles, which would need more outstanding bursts or larger gathers. The ingress checker bounds the number of channel banks held but does not count them exactly, and no test aborts a job between its first half streaming and its second half being announced.
- The elaboration check warns of about 40 reads past the end of arrays whose depth is not a power of two (FIFO, RAM wrappers, Gram array, ingress). By construction the index never gets there, but the netlist's value for such a read is undefined.
- A read or write port whose ARREADY or AWREADY never comes while IDs are still free times its bursts out one by one, and only raises the fatal event once all 16 IDs are held.
- Each DMA manager issues at most one burst address every two cycles, so a stream of one-beat bursts would be capped at half a beat per cycle.
- The port timing of the unit layouts assumes that every neighbouring unit sees the same clock insertion delay as the unit itself ("Layout of the units").
- ``SEQUENCE_ERROR`` detail 3 cannot be caused at the ports, as the specification states, so only the unit test ``ingress`` reaches it. ``top_stray_beat`` sends beats on IDs with no burst outstanding on both read ports and checks that they are dropped.
- ``top_port_fatal`` arranges two error log entries in one cycle, the entry of a job whose status response is held and the read manager's fatal entry, over offsets of -2 to +2 cycles around the edge measured for the fatal entry in a run of its own. That the two reach the error logic in one cycle is inferred from those measurements and is not seen at the ports. Entries from more than two units in one cycle are not arranged.
- ``top_port_fatal`` allows the fatal entry up to 64 cycles after 2 ``TIMEOUT`` from the sixteenth address handshake, which is the test's margin and not the specification's. Its check that no write is taken while halted starts 1,500 cycles after the fatal event, because the specification does not bound the writes that the write manager may already have queued.
- An ``ERRLOG_POP`` of an empty log in the cycle of a new entry is not tested, because "both take effect" does not say whether the pop then removes the new entry.
- ``top_errlog_pop`` sees a dropped entry only as a missing ``irq``, so it accepts a drop whenever the pop came after the job's status response. A block that dropped an entry arriving in those few cycles would also pass. The entry of a rejected descriptor comes 5 cycles after its status response in most trials and 7 in some, so the test measures the edge on every trial and repeats trials until a pop meets an entry.
- ``top_irq_race`` finds the edge that sets ``DONE`` from the first cycle in which ``irq`` is high, because the specification has ``irq`` follow ``IRQ_STATUS``. A registered ``irq`` would shift the test's W1C write by one edge.
- ``top_rlast`` turns off the RLAST assertion of the read-port checkers for its whole run, because the memory model breaks RLAST on purpose. The count of planted faults that reached the port is checked instead.
- The IDFT keeps a ping-pong pair of 3,240 x 43-bit banks in each of its four stages and in its output buffer, 1.39 Mbit in all against the 210 kbit of the architecture, because every stage reads a whole transform in its own order. A smaller unit would run the stages one after another, in place, on one frame buffer while the other buffer drains the previous transform and fills with the next one. Nothing of this is built. It would take:

  - Two buffers of 3,240 x 43 bits, 279 kbit. The architecture's 210 kbit assumes 16-bit I and Q, which the 43-bit buffer words of ``doc/arithmetic.rst`` do not allow.
  - Four points per cycle in each pass, because the up to four passes of a transform must end within the 3,240 cycles of one fill. Each buffer then needs banks that serve four reads and four writes per cycle, for example eight single-port banks with an address map free of conflicts for every radix from 2 to 10, and the engine needs four serial butterflies and four twiddle generators (about today's multipliers).
  - A fill that writes each input point at the address that the drain has just read. The drain reads in output order, so the buffer order is permuted anew for every transform, and a change of length must restart that chain of permutations without a gap. A third buffer (379 kbit in all) avoids the chain, because fill and drain then use separate buffers.
  - Block-floating-point headroom gathered per pass instead of per stage buffer, and checkers rewritten for one shared engine.
- The IDFT has 178 multiplier groups, 48 in each of the first three stages and 32 in the last, and its largest partial products are 24 x 11 bits (low part of a lane product) and 23 x 12 bits (low part of the twiddle product). A stage has as many butterfly lanes as its largest radix (10, 10, 10 and 6), and a transform whose radix at that stage is smaller leaves the other lanes idle.
- A 43-bit IDFT bank is tiled with 26 macros of 128 x 64 bits, the least area that the macro set offers, so the IDFT holds 260 RAM macros and a 26-to-1 read select per bank. A 43-bit macro of 2,048 or 4,096 words would take two or one per bank.
- The IDFT is in ``kt_mud.f`` inside the transform pass, and ``make elab`` passes with it. ``make lint`` also lints it on its own (``lint-idft``). Each stage and the output buffer synthesized alone meet 3,125 ps by the synthesis estimate (11 to 296 ps to spare), and their netlists meet it from every register and RAM macro with +58.9 ps or more (``make synth`` and ``make synth-paths`` on each, listed in ``doc/design.rst``). The whole 23-bit unit is timed with the paths between its stages in its layout (``kt_idft_flat``, below), which meets both corners, and in the full-size ``make synth``, where its unbuffered netlist misses by 12,270 ps behind one inverter with 327 loads (section "Setup slack of the synthesized netlist"). Its parts are proved equal to their RTL only where the RTL is defined, and only on netlists synthesized alone ("Targets not met or not measured").
- The IDFT's timing rests on register copies that carry the ``keep`` attribute. A flow that ignores the attribute merges the copies into registers of high fanout, and the unit then misses the clock again. The copies cost about 3,100 registers and 2% of the unit's area.
- The IDFT's slack is small against the spread of synthesis results, because the synthesis tool trades spare time for area across the whole unit. With 21-bit values, widening the butterfly hold registers alone moved the worst slack of a path in the output buffer, which that change does not touch, from 143.0 to 96.5 ps, and the worst netlist slack of the last stage moved between -36.5 and +96.1 ps with changes of the lane product split alone. With 23-bit values the twiddle product is split at twiddle bit 11 and summed in a step of its own, and the lane sums take two steps, so each stage is two cycles longer (fill latency 16,295 cycles, still one point per cycle).
- Synthesis of the IDFT reports six nets that drive many register inputs, the largest 370 of them, and leaves their buffers to layout.
- The IDFT relies on its source for a supported N_RB, a stable length over the transform and ``last`` on the M-th point. Only the checker's assertions catch a broken contract, and the unit does not recover from one. The transform pass keeps the contract also when a job is aborted, by finishing the row in progress with whatever its buffer holds.
- The transform pass ``kt_dfts_pass`` synthesized alone with its IDFT (``make synth TOP=kt_dfts_pass RTL_F=rtl/idft/kt_dfts_unit.f``, on the 21-bit IDFT) meets 3,125 ps on its netlist before placement with 14.8 ps to spare (in the IDFT's output normalization) and by the synthesis estimate with 69 ps, with 275,657 cells. Its scratch reader keeps the filled flag of its read slot in a register of its own, found for both next slots and chosen by the slot advance, because the flag lookup ahead of the read enable had missed the clock by 286.9 ps. This unit run has not been repeated with the 23-bit IDFT, whose transform pass is laid out with it (``kt_dfts_pass_flat``, below).
- The transform pass costs one idle cycle per row, so a job with N = 1 streams 0.87 points per cycle into the IDFT (``make test-dfts_pass``). Rows are not aligned to the 128-byte beat, and a beat that holds the end of one row and the start of the next is read twice.
- The transform pass keeps one set of sums and one erase map, and relies on the scheduler hold to keep every other job off the SME link until its pass is done. The checker asserts this (``a_collector_alone``), and the pass would restart its sums for a new job that broke it.
- The unit test of the transform pass drives every symbol-0 beat of the allocation but only one in 16 of the other beats, which carry nothing but erase flags. It checks the IDFT outputs only as far as they reach the beats unchanged, because ``make test-idft`` holds the IDFT itself.
- The IDFT error bound is held against ``numpy.fft`` on 97 transforms of one seed, among them inputs that gather their energy into one stage (``make test-idft``, 0.53 of the RMS limit and 0.18 of the peak limit), against a direct double-precision transform on seven kinds of input at every length (``make test-model_selftest``), on 424 saturating transforms (``make test-model_idft_saturation``) and on 636 gathered transforms (``make test-model_idft_gathered``). The IDFT has no formal proof.
- With 23-bit values and Q1.19 roots and twiddles, full-scale corners reach 0.08 of the RMS limit and 0.25 of the peak limit (``make test-model_idft_saturation``), and inputs that gather their energy into one stage reach 0.45 and 0.29 (``make test-model_idft_gathered``). The bound is still not derived for every input: the estimate for twiddle errors that line up under a saturated peak is about 20 LSB against the peak limit of 22 LSB. A twiddle is held to 3.5 LSB of Q1.19 (2^-17), because the 20-bit table index alone leaves up to 1.6 LSB at that scale.
- With the precoder export on both jobs, ``make perf`` measures 120,284 cycles per slot against 119,969 without it, but its two jobs draw channels of their own (860 steps promoted against 1,101), so the two figures do not compare like for like. On the same channels, a four-state run of the slot before the final merge took 119,796 cycles with the export and 119,854 without it. While the packer wrote the 33 lines of each block at 64 antennas and 8 layers as bursts of at most four lines, the slot took 128,018 cycles, because those bursts with the LLR runs exceeded the write port's burst rate (16 IDs, write responses 200 cycles after the last beat). The packer now writes bursts of up to 16 lines, and the channel tap's buffer peaks at 192 of its 256 beats without holding the link.
- The channel tap buffers 256 beats of 1,044 bits (about 267 kbit in a two-port RAM, not counted in the architecture's RAM table). It keeps all 16 layers of a beat, so at 8 layers half of every word is zero.
- The taps decide on the link's beat in the cycle it is offered (context lookup by tag, the test for subcarrier 12 r + 6 and the abort bit), and the ready of the ingress and scheduler links now passes through them. These paths have not been synthesized or timed.
- Both drop rules of the channel tap are reached only in its unit test (``prec_tap``), whose inverse side is a model that offers keys in channel order with at most four waiting. At the top level only the drop of an aborted job's channel with no inverse waiting (``c_drop_aborted``) is reached, 29 times in ``top_precoder_abort`` (the coverage build at seed 1).
- The channel tap compares the subcarrier as well as the tag of the head channel with the front key. A tap that compared the tag alone passes ``prec_tap``, because keys arrive in channel order and a tag is not reused while the tap holds one of its channels, so the subcarrier compare only guards that contract.
- The Verilator release in use keeps the first of two nonblocking writes to one variable that a suspended process makes in one time step. A testbench driver must therefore write each signal at most once per time step. The task-based drivers of the unit and top-level testbenches were searched by a script for a write after the last wait of a task, and the callers of the seven tasks it found were read. Only ``dfts_pass`` wrote twice, and it is fixed.
- ``top_precoder_backpressure``, ``top_precoder_abort`` and ``top_dfts_backpressure`` stop the write port far longer than the 10% of withheld ready that the cycle bound assumes. Every cycle in which the port stood still after a job's count had started is added to that job's bound, so these tests check the bound of the specification plus the stopped time.
- ``top_precoder_abort`` places the abort of its two SLVERR kinds from the ports: the failing burst is released only once the write port has stopped and every channel beat of the job's earlier RBs has arrived, and the test fails when those conditions are not met. The timeout kind cannot be placed this way, because its abort comes ``TIMEOUT`` cycles after the address, so it is only checked against the same conditions.
- The case tests (``top_corners``, ``top_accuracy``, ``top_accuracy_modes``, ``top_bound``, ``top_boundary_step``, ``top_review_modes``, ``top_llr_order``, ``top_dfts_faded`` and ``top_precoder_conjugate``) take their inputs from ``dv/py/kt_case.py`` with the fixed seed of each case, so ``SEED`` changes only the memory timing and the random start state of these runs, not their data.
- In ``top_precoder`` at ``SEED=3`` the first job (32 antennas, 16 layers, 4 RBs) took 16,609 cycles against its cycle bound of 17,408 (95.4%), the closest any job came to its bound in a sweep of the top-level tests at seeds 2 and 3. A short 16-layer job with more write backpressure could exceed the bound.
- ``top_abort_wide`` places each timeout abort at the failing burst's address handshake plus ``TIMEOUT`` rather than observing it, and its check on reads of the aborted job fails only on reads after the job's status record, because the specification bounds no earlier ones. A late ``RLAST`` is not among its kinds of failure. ``top_rlast`` and the unit test ``dma_rd`` plant one, on jobs and bursts of their own.
- In the read timeout phases of ``top_precoder_abort`` the write port stops in pieces of 3,000 cycles with 16 open cycles between them, because a write wait of ``TIMEOUT`` (4,000) cycles ends the job ahead with ``WRITE_ERROR``. The test relies on the open cycles restarting the block's write wait timers, as the rule of no beat for ``TIMEOUT`` cycles implies. The test takes the abort to fall ``TIMEOUT`` cycles after the failing burst's address handshake and fails when that cycle is not a stopped one. At seed 4 it fell one cycle into the 16 open cycles after the second piece, so the test fails there on its own precondition, while the job ended ``ABORTED`` with detail 3 and every other job was bit-exact. The chance is about 16 in 3,016 per timeout phase. ``make test`` runs seed 1, where it passes.
- The scratch fence monitor counts a scratch write burst as answered once its address is ``TIMEOUT`` cycles old, while the block times the response from the burst's last data beat. A scratch read issued in between is not reported.
- After a scratch write error the scratch bytes of the failed burst's 4 KB page are not known, so the model claims no LLR of a row that reads that page. ``top_dfts_errors`` checks that every such LLR is written exactly once, not its value.
- Resets in the transform pass are tested at three points: a few hundred cycles after the first scratch read (``top_dfts_reset``), while the fence waits on held scratch write responses, and while the last LLR row of the pass is written (``top_dfts_reset_points``).
- ``top_dfts`` draws up to 8 layers and 16 RBs per job at its default plusargs, beside one 270-RB job. Sixteen layers run only with ``+max_layers=16``.
- ``top_dfts_faded`` compares with the float model only LLRs below 120 in magnitude. Saturated LLRs are held bit-exact against the C++ model only.
- The precoder export drops the lines of an aborted job at its output, but still computes the job's RBs. It pairs the channel and the inverse of an RB by arrival order, so a unit upstream that drops one half of an aborted job's RB and not the other would pair the wrong halves (the checker's ``a_same_subcarrier`` fires). The wiring must deliver both halves of every RB or neither, or the unit must match them by tag and subcarrier.
- The precoder's shared exponent comes from the bound ``(A^-1)_ii`` on every column, not from the largest weight, so a column spread evenly over 64 antennas uses about 12 of the 16 bits. One exponent per RB also leaves the strong layers' columns with fewer bits than the weak layer's at a large power spread.
- The precoder's error bound is a first-order bound and is claimed only where ``kappa^1.5 U 2^-14.5 <= 1/8``. Of the 90 drawn blocks of ``make test-precoder``, 9 (square 16-antenna channels and identical users) are outside that range and are held bit-exact only.
- The precoder test takes X as the correctly rounded inverse of A' in most RBs. Only 12 RBs take the Cholesky engine's inverse (from the C++ model), and for those the error is measured (at most 0.30 of the bound on 9 of them) but no bound is stated.
- The precoder reads the lower triangle of X from the full rows that the link delivers. This equals the specification's ``conj(X_ij)`` for every value of the symmetric 18-bit format, and would differ only for a component of -2^17, which no unit produces.
- The precoder has 32 complex MAC lanes, against about 16 in the architecture, because (64, 16) needs 16,384 complex MACs per RB within 984 cycles. At eight layers or fewer half of them are idle.
- Synthesized alone, the precoder meets the clock before placement with 61.5 ps to spare, but the synthesis tool's layout estimate leaves only 10 ps. Its layout (``kt_precoder_flat``, below) meets both corners, and in the full-design ``make synth`` its MAC products miss by 77.9 ps on the unbuffered netlist. Its slot RAMs are 32 and 16 words deep, so they fill only part of each 64-word macro (154 macros, 8,691 um^2).
- The precoder export has no formal proof.
- A ``FAILED`` subcarrier 6 cannot be produced from the ports (see the design review), so the ``FAILED`` header and the zero block of such an RB are checked only in ``model_selftest`` and ``precoder``. ``top_precoder`` reaches ``LOADED``, zero columns (one layer and every layer), ``CLIP_CHANNEL``, a passing step and a promoted step at subcarrier 6, and fails if any of them is missed.
- The top-level precoder tests hold the design's blocks bit-exact against the job model, which forms them with the same stage functions that the unit test checks (``kt_model_precoder``). Only ``top_precoder_conjugate`` holds the blocks against the floating-point model, on its own jobs. It prints their error against the double-precision ``conj(H A^-1)`` without a limit, because the bound of ``doc/arithmetic.rst`` assumes a correctly rounded inverse and the Cholesky engine adds its own error.
- ``top_precoder_conjugate`` measures the downlink leak only on RBs without ``LOADED``, ``FAILED`` or ``CLIP_CHANNEL`` and with at least two valid layers. Its jobs run at 20 dB SNR on 16 to 64 antennas with up to 16 layers. A square 16 x 16 channel leaks up to -5 dB in the float model as well, so it is left out.
- The precoder error bound of ``doc/arithmetic.rst`` is claimed only where ``kappa^1.5 U 2^-14.5 <= 1/8``. After a loading of 2^-8 the 34 ``LOADED`` RBs of ``make test-model_selftest`` (identical layers without noise) have kappa from 170 to several hundred, so none of them is inside the claim. Their weights are held only against the float value of their own inverse, with the hn and output terms of the bound.
- The random RBs of ``make test-model_selftest`` reach EW from -34 to -14 and channel exponents from 0 to 14. The ends of the range -59 to 9 that the specification states for the precoder exponent are not exercised.
- The scheduler's step result buffer holds 32 rows of 640 bits (about 20 kbit) beside the inverse store, because Cholesky and step results share the store's one write port and the step response has no ready.
- A promoted subcarrier holds its inverse-store entry from its step through its Cholesky inverse until the feed reads it, about 330 cycles at 8 layers (about 90 in the step engine and 250 in the Cholesky engine, read from a trace of ``top_promotion_rate``).
- The step reader sends one request at a time. In ``top_promotion_rate`` it starts a step every 35.9 cycles on average, in pace with the Gram array, and at the end of a job the step engine (26.8 cycles per request) holds it back, not the window (read from a trace of the test).
- The window's two banks serve the feed, the Cholesky request reader and the step reader, at most one reader per bank and cycle, so two readers whose next words share a parity wait for each other. In adaptive mode at S = 12 that is about 24 words per subcarrier at 8 layers and 60 at 16, against 33 and 82 cycles. Full promotion needs 34 and 94 words.
- The entry information beside the store (exponents, flags, step error, layer and channel exponents) is kept in flops for 32 entries, about 5 kbit.
- The engines of ``make test-sched`` return fixed functions of each request. The step arithmetic, promotion and equalization behind the scheduler are checked bit for bit in ``make test-sched_sme``, at 64 antennas and 8 and 16 layers only.
- The packer trusts the transform pass to send its beats in the order of the beat format. ``kt_pack_pass`` ends a layer's last line on the beat of symbol 11 that holds the last time point, and only the checker's ``a_pass_order`` catches a broken sequence.
- The transform-pass LLRs and the precoder lines use ``kt_pack_lines`` queues of eight and 16 525-bit lines, which ``kt_fifo`` places in two-port RAMs. The synthesis figures below were taken with a precoder queue of eight lines.
- ``kt_pack_lines`` drops a line of an aborted job only when no taken burst still owes data, which is right only while its consumer takes the bursts of the oldest job alone. A consumer that took a later job's burst while an aborted job's unclosed lines sat ahead of it would send those lines as that burst's data. ``kt_pack`` keeps the rule, and ``kt_pack_lines_chk`` asserts that every data beat belongs to the oldest burst taken.
- The run requests of ``kt_pack_lines`` and ``kt_pack_drain`` fall without a take when their job is aborted. ``kt_pack`` decides on a take in the cycle it sees the request, so nothing is lost, but neither output is a valid and ready handshake that another consumer could hold.
- Synthesized alone behind its flat-port wrapper (``make synth TOP=kt_pack_flat RTL_F=syn/kt_pack_flat.f``), the packer takes 54,376 cells and 34,847 um^2. The synthesis estimate with wires, clock tree and buffers meets 3,125 ps with 212 ps to spare, but the netlist itself misses it by 138 ps. Its worst path runs from the context port, which the wrapper gives an input delay of 625 ps, through the three-operand sum of a layer's LLR base in ``kt_pack_pass``. Paths from the first-beat flag of ``kt_pack_pass`` through its emit decision into the output stage of the line queue miss by up to 114 ps on unbuffered nets of high fanout. Its layout is in the section "Layout of the units".
- The fault map of a job with DFT-s-OFDM layers is written during retirement, before the transform pass ends, and only its status record waits for the pass.
- Verilator compiles every process of the top-level testbench into one C++ coroutine, with the tasks and functions that it calls inlined. While one process ran every test, that coroutine had 361,000 lines and filled a 30 MB file, which took most of the 37 minutes of the build (``make perf``). The core and job-path tests now run in a process each, and the DFT-s-OFDM and precoder tests in one process per group, so the largest coroutine (``top_irq_race``) has about 70,000 lines. A test added to one of the two groups still grows the coroutine of its group.
- With the test processes split, most of the build of the top-level testbench is the design itself. With coverage on and ``JOBS=2`` the build took 15.4 minutes, 23.7 CPU minutes, on this machine while other jobs kept it loaded (``make top-tb SIM=verilator JOBS=2`` with the Verilator flags of ``make coverage``). Without coverage it took 7.5 minutes, 11.7 CPU minutes (``make test-top_smoke SIM=verilator JOBS=2``, which builds the testbench and runs the smoke test). The largest generated file is now 7.9 MB, the coverage set-up of the design, against 30 MB before. The files of the test processes compile without optimization (``dv/tb/kt_tb_opt.mk``), which saves about 5 CPU minutes, while the design's files keep ``-Os`` and take most of the 23.7 CPU minutes. The 32 tests of that build took 684 s in all, against 649 s with the test processes at ``-Os`` in the coverage run, and ``top_random`` alone took 7% more CPU time.
- The write manager orders a job's write errors by the cycle in which each burst failed, and ``doc/interface.rst`` places an error response's failure in the cycle after its handshake, where the response has passed the manager's response register. A timeout in the cycle after an error response of the same job therefore ties with it and goes first when its burst was issued first. ``dma_wr`` and ``kt_dma_wr_chk`` count failure times by that rule, and no test places a timeout in that cycle on purpose.
- The transform pass and the small-matrix engine each end their output FIFO with the same discard of an aborted job's head beat (``kt_dfts_pass.sv`` and ``kt_sme.sv``). The two are kept apart, because the engine's copy shares its register block with the engine's occupancy count.
