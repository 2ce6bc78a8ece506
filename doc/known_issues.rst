============
Known issues
============

Each line gives the item and its reason. Items are removed when the work
lands and its tests pass.

Features not built yet
======================

* Fail capture (vector FIFO, collector, 16-record log, overflow counter, stop
  on the Nth fail and resume). Its protocol is fixed and model-checked in
  ``hold_protocol.rst``. The wrapper presents its compare results at
  ``o_cmp_*`` and ties ``o_hold_req`` low until then. RESUME is refused
  because the block never stops.
* Redundancy analysis, repair chain and retest. ``o_mem_repair`` is driven 0.
* Fuse controller and power-on repair load. The fuse port is idle, and
  ``o_repair_valid`` follows the synchronized ``i_por_n``, as in a build
  without HAS_REPAIR, because there is no repair to load.
* ROM test. ROM ports pass the functional ROM port through and
  ``o_rom_test_mode`` is 0. A run with ``MODE.src`` = ROM test ends at once
  without slots.
* Registers of these units (0x040 to 0x05F, 0x060 to 0x0FF, 0x100 to 0x2FF)
  answer with an error.

Checks not run yet
==================

* ``make pnr`` (layout of the pnr build with the ASAP7 fakeram macros) and the
  gate-level start-from-X check in Icarus. Only synthesis and
  post-synthesis timing (``make synth``) were run.
* Coverage and formal proofs are not in CI yet. The mutant table
  (``dv/mutants/mutants.tsv``) holds 30 rows drawn from the units whose own
  tests pass. One row (M11) is waived with its reason in
  ``dv/mutants/waivers.txt``.
* The gate-level start-from-X check has not been run, so the bridge's
  handshake levels leaving reset from X have been shown in RTL simulation
  with random initial values only.
* The pnr build has no top-level run. It is linted, elaborated and
  synthesized.

Test results
============

* The built-in set misses 8 of the 5,000 campaign faults (99.84 %, target at
  least 99 %). All are idempotent coupling faults between neighboring bits of
  one word on instances without column mux, which solid and checkerboard
  backgrounds cannot sensitize. The misses are printed by
  test-campaign-model.
* Retention faults are not in the campaign, because the built-in set has no
  pause. The model tests cover them with programs that pause.
