============
Known issues
============

Each line gives the item and its reason. Items are removed when the work
lands and its tests pass.

Checks not run yet
==================

* ``make pnr`` has not completed after two layout runs. The layout top maps to
  101,710 cells, so the flow lays the block out unit by unit. The second run
  used the sources before the last fixes to the collector (log read after
  RESUME), the scheduler (test mode from the accepted START) and the register
  file (ABORT in the last cycles of a run), each of which adds a gate or two
  to its path. Its results are in the README. Eleven units are routed with no
  DRC violation and no negative slack at WC or BC. What is left, with the
  best figure of each:

  * ``cmb_sequencer`` was stopped in the first pass of detailed routing, at
    90 % of the pass with 3,583 violations, after about an hour. After global
    routing its worst setup slack at WC was +417.6 ps. The first run stopped
    at 5,729 violations after the first pass.
  * ``cmb_collector`` was stopped in the first pass of detailed routing, at
    40 % with 1,369 violations. After global routing its worst setup slack
    at WC was +0.5 ps, on the combinational register read from
    ``i_reg_req`` to ``o_reg_rsp``, which the unit's own input and output
    delays leave almost no time for. The read after RESUME now adds a gate to
    that path, so it must be registered or its unit constraints split before
    the unit can pass.
  * ``cmb_regfile`` and ``cmb_wrapper_7`` had not finished when the figures
    were taken.
  * ``scripts/pnr_report.py`` fails ``cmb_tap_access`` because
    ``scripts/pnr_timing.tcl`` misses the ``o_tdo_en`` output path launched on
    the falling edge of TCK. The flow's final report gives it +3,727.9 ps,
    while the per-corner script gives +4,114.1 ps for TCK at WC.
  * The pin-bound small units (fabric, APB slave) get a die sized by cell
    area only. The fabric's first routing pass left 398 violations, which the
    later passes cleared.
* ``.ci/run`` was timed on this 8-core machine only, while three layout runs
  used most of its cores: 44 minutes and 153.7 CPU minutes, against 30
  minutes on 8 cores. Its time on 2 cores (target 100 minutes) was not
  measured. At the CPU time of that run it cannot be less than 77 minutes.

Gate level
==========

* Verilator 5.052 cannot run the flow's models of the ASAP7 flops. It turns
  the table primitive of a flop into a process that writes the flop state
  with a blocking assignment at the clock edge, and its schedule can run that
  process before another flop on the same edge reads the state. The smallest
  case is a shift register of eight DFFHQx4 cells joined by BUFx2 cells. In
  Verilator a pulse reaches the second flop on the same edge as the first,
  one cycle early, while Icarus moves it one stage per cycle. With the flow's
  models every macro of the netlist failed most of its reads in March C-.
  ``make gate-verilator`` replaces the two flops of the netlist (DFFHQx4 and
  DFFASRHQNx1) with models in ``dv/gate`` that use nonblocking assignments,
  and with only that change March C- passes on every macro. The
  start-from-X checks stay with Icarus, because Verilator has no X, and the
  harness cases (model comparison, the TAP run with a stuck-at cell) do not
  run on the netlist.

Test results
============

* The built-in set misses 8 of the 5,000 campaign faults (99.84 %, target at
  least 99 %). All are idempotent coupling faults between neighboring bits of
  one word on instances without column mux, which solid and checkerboard
  backgrounds cannot sensitize. The misses are printed by
  test-campaign-model.
* Retention faults are not in the campaign, because the built-in set has no
  pause. The model tests cover them with programs that pause.
* A few statements of the specification have no test. These are a write to
  ``FUSE_PULSE`` while PROGRAM runs, which takes effect from the next pulse,
  the live ``PC`` register with its loop depth during a run, and data bits
  above an instance's width on ``i_mem_rdata`` at the top level. The unit
  benches of the wrapper and the analysis drive such bits, but the harness
  memories never do. The 32-bit saturation of ``STEPS``, ``RUN_CYCLES`` and
  ``LOG_TOTAL`` cannot be reached in simulation.

Mutants
=======

* The eqy proofs of the wrapper mutants M18 and M23 cover instances 0, 2 and 6
  of the default build, one per read latency. The other instances differ in
  data-path parameters only and are not proved.
* Mutants M49 and M58 change no output of the repair chain. Only assertions
  kill them. M49 sets ``closing_r`` out of reset, which
  ``a_fuse_step_bounded`` counts against the short rotation of the pnr build,
  and M58 gives every level of the command tree one node per instance, which
  the tree's check of a single root node rejects.
* A row is applied to the line nearest its recorded number that holds its old
  text. Where that text occurs more than once in a file, an edit above the row
  can move it onto another copy, so the line numbers of such rows must be
  checked whenever their file changes.

Limits of the specification
===========================

* The specification requires ``i_trst_n`` to be low for at least four rising
  edges of a running TCK before the core resets end at power-up. The TCK side
  of the bridge keeps the synchronous reset of the rest of the block, so it
  resets only on TCK edges. A system that releases the core resets earlier,
  or keeps TCK stopped, lets the core sample an unknown request level. In the
  netlist run from X in Icarus with the core resets released after two i_clk
  edges, the register file, scheduler and sequencer state became unknown
  within 40 cycles and stayed so. ``make xcheck`` and ``make gate`` follow the
  rule.
* Two to four flipped bits inside the span of an interrupted segment are not
  flagged as corrupt. The load skips that span without decoding it (only the
  search for the commit constant reads it), and FUSE_STATUS flags the segment
  as interrupted. The segment is never applied, so no wrong repair results.
  The fuse target's images with flips are complete images.
* A load rotation waits one cycle for each record of an instance without
  spares, on top of ``CHAIN_LEN`` + 4 cycles. The rotation bound of
  ``CHAIN_LEN`` + 16 therefore holds for up to 12 such records in one fuse
  segment. Only a hand-made image has them, because PROGRAM never writes a
  record for an instance without spares, and no build has more than 8.
* Assertions can fire in the first two cycles from random initial state,
  before the reset synchronizer output is known. The suites that check
  assertions count them from the end of the first reset.
