Design review
=============

The plan was reviewed twice before design work by readers who had only the requirements and the plan. Each finding below is a case that they worked through and showed to fail. The table keeps the case, its severity, what the design does about it, and the test or run that covers it. A finding whose test does not exist yet says so.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - A DFT-s-OFDM job on 270 RBs followed by a full CP job deadlocks, because the next job's LLRs fill the gather banks and the demapper while the transform pass waits behind them.
     - high
     - The scheduler retires no RE of the next job while a transform pass runs, tile reads go only into reserved space, and scratch reads have priority on the sample port. Stated in the specification and built, with the hold asserted in the scheduler checker.
     - ``top_dfts_deadlock`` (two DFT-s-OFDM layers on 270 RBs followed at once by a full-carrier job of 8 CP-OFDM layers at 256QAM, 200 cycles of latency and 10% of ready withheld, the cycle bound checked on both jobs, both bit-exact), ``top_dfts_backup`` (the next job's tiles are read while the pass runs), ``top_dfts_backpressure`` (the write port stopped for 200 to 2,500 cycles at a time, at least twice during each of five transform passes, with a CP-OFDM job behind them, all bit-exact).
   * - A transform pass reads scratch rows whose writes are still in flight.
     - high
     - The transform pass starts only after every scratch write of the job has its write response.
     - ``top_dfts_fence`` (scratch write responses held 8,000 cycles past the job's last scratch write, and a job with write responses 1,000 cycles after the data against reads after 50). A monitor on the ports fails any scratch read issued while a scratch write of its job has no response or a scratch byte of the job is unwritten, in every top-level test. ``top_dfts_reset_points`` resets the block while the fence waits on held scratch write responses and then runs exact jobs.
   * - Averaging SINR over a half-faded DFT-s-OFDM allocation reports 17 times too much confidence.
     - high
     - Only mu is averaged, and rho is formed once from the average.
     - ``top_dfts_faded`` (one half of the allocation 20 dB down, gains near 0.99 and 0.5: the status SINR matches the float rho_bar within 1/16 + 1% and every LLR the float model within 1.5 + 3%), and ``model_cases`` holds the bit-true model to the same case.
   * - One exponent per matrix leaves the strong layers 4 bits at a 40 dB spread, with -17 dB error and a reported 57 dB SINR.
     - high
     - Per-layer power-of-two scaling inside the 40-bit accumulators (A' = E A E), folded back into x, mu and the LLR scale.
     - ``top_corners`` (40 dB spread, exact mode, against the model and the floating-point reference), ``top_review_modes`` (36 dB between two layers in adaptive and approximate mode), ``top_precoder_conjugate`` (exported weights of a job with 30 dB between layers, against the model and applied to H^T).
   * - Steps from a LOADED or FAILED base pass unflagged, because R was formed from A_w - A_c.
     - high
     - R is formed as I - X_c A_w from the inverse the base actually holds, so a singular or zero base fails the test.
     - ``top_review_modes`` (N0 = 0 with identical users in adaptive mode at S = 12 and 3 and in approximate mode, every base loaded, every step must be promoted or flagged), ``model_selftest`` (a zero base and a loaded base against the singular neighbour both fail), ``top_precoder`` (identical users with N0 = 0 at S = 12, 6, 3 and 2, so that subcarrier 6 is a loaded base or a step from one, with its precoder block bit-exact against the model). No top-level test produces a FAILED base. The loading of 2^-8 keeps every pivot of a layer-scaled Gram matrix above the failure threshold of 2^-12, and no input was found that breaks the range of L^-1 instead, so the zero base is covered in the model self-test and the unit tests only.
   * - A clipped channel value on a strong layer flags only that layer, and the weak layer keeps a wrong filter and 48 dB reported SINR.
     - medium
     - A clipped channel value flags and erases every layer at that subcarrier.
     - ``sme`` (flag and erasure rules), ``top_corners`` (clipped channel under a 40 dB spread).
   * - The residual test squared the Lemma 4 bound in approximate mode, and the invariant scaled by the equalized vector instead of the exact one.
     - medium
     - One test in both modes, ``(||R||_F^2)^(K+1) <= tau^2`` and ``||R||_F^2 < 1``, and the invariant in the specification uses the exact vector.
     - ``top_robustness`` (stress set in both modes, K = 1 to 3), the bound monitor of the top-level testbench on every stepped subcarrier of every test, ``model_selftest`` (test outcome, weighted norm and symbol bound against double precision).
   * - 16-layer sizing: window slots, channel buffer, Cholesky engine and gather were sized for 8 layers.
     - high
     - Window of 32 slots at 16 layers, channel buffer for a 16-layer tile, Cholesky engine sized for 16x16, G chosen per job.
     - ``sched`` (full window at 16 layers), ``sched_sme`` (the scheduler with the small-matrix engine at 8 and 16 layers in every mode, bit-exact against the model), ``chol_rate`` (70.9 cycles per 16x16 against 82), ``top_random`` (U up to 16).
   * - Full-carrier DFT-s-OFDM layers cannot meet 150,000 cycles.
     - high
     - Target 1 is measured on CP-OFDM layers, and DFT-s-OFDM jobs are reported separately.
     - ``make perf`` measures full-carrier jobs (270 RBs, 64 antennas, 8 layers) with one and with two DFT-s-OFDM layers and prints them as design figures beside target 1.
   * - At 3% delay spread most subcarriers are promoted, far past a 9,000-cycle Cholesky budget.
     - medium
     - The Cholesky engine sustains the Gram array's rate, so full promotion runs at exact-mode speed.
     - ``chol_rate`` measures the engine rate, ``top_promotion_rate`` times a fully promoted 24-RB adaptive job against the same job in exact mode (fails, see ``doc/known_issues.rst``), ``make perf`` times a fully promoted full-carrier job, and ``top_accuracy_modes`` checks the multipath jobs, most of whose steps are promoted.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - Two layers 36 dB apart: the residual of the layer-scaled matrices passes while the true residual is 41, and the weak layer's LLRs are confident and wrong.
     - high
     - The specification weights each squared residual entry by the layer exponents of the subcarrier before the norm (``doc/arithmetic.rst``, adaptive step).
     - ``top_review_modes`` (two layers 36 dB apart in adaptive and approximate mode, symbols against double-precision MMSE and every step over the bound promoted or flagged), ``model_selftest`` (weighted norm against double precision with up to 12 dB between layers).
   * - The exported precoder lacks the conjugate that TDD reciprocity needs, so one user receives nothing.
     - high
     - The specification exports conj(H A^-1) and states that the weights apply to the downlink channel H^T.
     - ``float_model`` and ``model_selftest`` apply the float and the bit-true weights to H^T, with and without the conjugate. ``precoder`` holds every block of the unit against the double-precision conj(H A^-1). ``top_precoder_conjugate`` reads the blocks that the design wrote back from memory, applies them to H^T of subcarrier 6 and requires every user's leak from the other streams to be at least 20 dB below its own stream, which the same weights without the conjugate miss. ``model_precoder_conjugate`` runs the same case through the bit-true model alone.
   * - The next job fills both gather banks before a DFT-s-OFDM job's transform pass starts.
     - high
     - The specification blocks retirement of the next job from the DFT-s-OFDM job's last retired subcarrier until its last transform-pass LLR has entered the packer.
     - ``top_dfts_backup`` (a CP-OFDM job waits behind a pass that runs on four DFT-s-OFDM layers, bit-exact), ``top_dfts_deadlock``.
   * - The SINR of a Neumann-approximated inverse is wrong by a factor of 900, or negative.
     - high
     - The noise fraction 1 - mu is formed directly as (N0/Es + loading) X_ii for every inverse, with the noise term kept at its own exponent. The Neumann error term is stated for adaptive mode.
     - ``sme`` and ``model_selftest`` (exact inverses, and the step error term against double precision), ``top_modes`` (random jobs of both modes, bit-exact).
   * - An aborted job's tag is reused while its results are still in the Cholesky engine.
     - high
     - Every unit reports the tags it holds. The status of an aborted job waits until no unit holds its tag, and the context is freed only after the status write completes.
     - ``sched`` (abort with engine responses due), ``top_errors`` (a 16-layer job aborted on a late tile with 15 of its inverses still in the Cholesky engine, then five jobs, the fourth of which reuses its tag), ``top_precoder_abort`` (export jobs aborted by SLVERR on a channel or sample read and by a read timeout while the write port is stopped and their channels wait in the precoder's tap, followed by two export jobs that must be bit-exact, with the SLVERR aborts placed from the ports inside the stopped time and the test failing when they are not).
   * - A lost write response or 16 lost read responses hang the block without an interrupt.
     - high
     - AW, W and B waits are timed out like reads. A port whose IDs are all held by timed-out bursts raises a fatal entry and halts.
     - ``dma_rd`` (all 16 IDs timed out, then the fatal event), ``dma_wr`` (B timeout, all IDs timed out), ``top_errors`` (read timeout with a late response), ``top_write_timeout`` (AWREADY and WREADY held past ``TIMEOUT``), ``top_write_b_timeout`` (a write response held past ``TIMEOUT``), ``top_port_fatal`` (every ID of the channel and of the sample port held by timed-out bursts, the fatal entry, ``FATAL``, the halt, then reset and a job on the same port).
