============
Known issues
============

Each line names a feature that is missing, a test that fails or a target that is not met,
and gives the reason.

* jc_iq is not built yet, so issue queues, register files and bypass are missing.
* jc_fp is not built yet, so no FP instruction executes.
* jc_lsu is not built yet, so loads, stores, ordering checks, LR, SC, AMOs and the
  runahead cache are missing.
* jc_rob is not built yet, so nothing commits and no trap, CSR or interrupt is handled.
* jc_ra is not built yet, so no hart enters runahead.
* The core is not yet integrated at the top level, so no program runs on the RTL and no
  target is measured.
