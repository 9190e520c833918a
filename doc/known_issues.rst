Known issues
============

Every open item of the block stands here, one line and a reason each. Tests listed here still run in every ``make test`` and are counted as failed, but do not fail the run.

Failing tests
-------------

- Test ``top_smoke_fourstate`` fails: in the four-state simulator the Cholesky engine passes unknown values from unwritten context storage into the reciprocal square root, its checker fires and the first job never completes. Verilator's random initial values hide this.

Missing features
----------------

- Adaptive mode (FADE step, promotion and reassembly) is not built. Such a descriptor completes with ``UNSUPPORTED``.
- Approximate mode (alpha-scaled initializers with one to three Neumann terms) is not built. Such a descriptor completes with ``UNSUPPORTED``.
- The transform-precoding IDFT is not built, so a DFT-s-OFDM layer completes with ``UNSUPPORTED``. ``KT_HAS_IDFT`` does not yet change the build.
- The precoder export is not built, so a descriptor that asks for it completes with ``UNSUPPORTED``. ``KT_HAS_PRECODER`` does not yet change the build.

Targets not met or not measured
-------------------------------

- Target 1 (adaptive mode, spacing 12, full slot within 150,000 cycles) is not measured, because adaptive mode is not built.
- Target 2, adaptive half (-30 dB on multipath up to 3% delay spread), is not measured, for the same reason.
- Target 3 (robustness on the stress set) is not measured, for the same reason.
