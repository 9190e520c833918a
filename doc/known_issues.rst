Known issues
============

Every open item of the block stands here, one line and a reason each. Tests listed here still run in every ``make test`` and are counted as failed, but do not fail the run.

Failing tests
-------------

None at present.


Missing features
----------------

- Adaptive mode (FADE step, promotion and reassembly) is not built. Such a descriptor completes with ``UNSUPPORTED``.
- Approximate mode (alpha-scaled initializers with one to three Neumann terms) is not built. Such a descriptor completes with ``UNSUPPORTED``.
- The transform-precoding IDFT is not built, so a DFT-s-OFDM layer completes with ``UNSUPPORTED``. ``KT_HAS_IDFT`` does not yet change the build.
- The precoder export is not built, so a descriptor that asks for it completes with ``UNSUPPORTED``. ``KT_HAS_PRECODER`` does not yet change the build.

Targets not met or not measured
-------------------------------

- Sixteen layers on 136 RBs and DFT-s-OFDM jobs are design figures to be measured and reported. Neither is measured yet (``make perf`` runs 8 layers on 273 RBs only).

- Target 1 (adaptive mode, spacing 12, full slot within 150,000 cycles) is not measured, because adaptive mode is not built.
- Target 2, adaptive half (-30 dB on multipath up to 3% delay spread), is not measured, for the same reason.
- Target 3 (robustness on the stress set) is not measured, for the same reason.

Weaknesses
----------

- The Cholesky engine has 80 complex MACs (five cores of 16 lanes) against the architecture's 32 to 48, and 660 kbit of context storage.
- Synthesis of one Cholesky core at the slow corner shows -104.5 ps worst slack, all in the 26 x 13 partial products of the MAC. The fix is a three-way split of the multiplier with one more MAC stage. The full design has not been synthesized (``make synth``) or laid out (``make pnr``).
- The scheduler's window takes 534 kbit and its inverse store 147 kbit, against the architecture's 380 and 80, because the upper triangle is not packed.
- The small-matrix engine needs 12 ceil(U/4) output cycles per subcarrier, so four layer-REs per cycle hold only when U is a multiple of 4.
- Ingress holds 1.5 tiles in flight at 64 antennas and 16 layers, against three at 8 layers.
- The elaboration check warns of about 40 reads past the end of arrays whose depth is not a power of two (FIFO, RAM wrappers, Gram array, ingress). By construction the index never gets there, but the netlist's value for such a read is undefined.
- A read or write port whose ARREADY or AWREADY never comes while IDs are still free times its bursts out one by one, and only raises the fatal event once all 16 IDs are held.
- Each DMA manager issues at most one burst address every two cycles, so a stream of one-beat bursts would be capped at half a beat per cycle.
- Not covered by a top-level test yet: a failed status write, write address, data and response timeouts, RLAST faults (SEQUENCE_ERROR) and a simultaneous W1C and event. The unit tests ``dma_rd``, ``dma_wr`` and ``pack`` and the proof ``regs_prove`` cover these paths in their units.
- The top-level testbench matches write bursts to jobs at the address handshake, so write data that arrives before its address is not attributed, and "status after all write responses" is checked at the status address only.
