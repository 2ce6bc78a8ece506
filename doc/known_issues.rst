============
Known issues
============

Each line gives the item and its reason. Items are removed when the work
lands and its tests pass.

Checks not run yet
==================

* ``make pnr`` routes every unit of the pnr build with no DRC violation and
  no negative slack, but the sequencer was laid out from the sources before
  its last two changes (the saturating step count and the retest clear slot
  under an ABORT), which add a comparator and a gate to it. Its layout takes
  about two hours on two cores, and it was not run again. The synthesized
  tops meet timing with both changes (``make synth-default``,
  ``make synth-pnr``, sequencer endpoints at +1,006.0 ps in the default
  build). The collector has the least setup slack of any unit, +28.0 ps at
  WC, on its combinational register read from ``i_reg_req`` to
  ``o_reg_rsp``, which its own port budgets leave little time for. The
  pin-bound small units (fabric, APB slave) get a die sized by cell area
  only.
* ``.ci/run`` was timed on two cores of this machine only (82 minutes, target
  100), while layout and synthesis runs used the others. Its time on eight
  cores (target 30 minutes) was last measured on the release candidate
  (1,100 seconds). That run failed one check, the random bench of the
  sequencer proof (sim-seq), on an assertion that was then moved to
  ``cmb_top``. The bench and the suites it touches passed when run alone, but
  the whole run was not repeated.

Timing
======

* The register access path (APB slave or TAP bridge, arbiter, register file
  decode, the unit that owns the register and back) and the hold and done
  paths between the wrappers, the fabric and the sequencer each cross several
  units in one cycle. ``make pnr`` times each unit alone against the port
  budgets of ``syn/constraints.sdc``, so these paths are timed whole only in
  the synthesized tops, before placement. No routed figure exists for them.
* ``syn/constraints.sdc`` makes ``i_clk`` and TCK asynchronous groups, which
  cuts every path between them. The bridge holds its command and response
  stable for at least a TCK period before the request or acknowledge level
  passes its synchronizer, so the payload needs no tighter bound, but no
  maximum delay constrains the skew of the payload wires against the level.
  A routed layout of the whole block would need one.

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
* An ABORT accepted in the cycle right after a START leaves every
  ``FAIL_COUNT`` at the previous run's value, while ``INST_FAIL`` and the log
  clear, because the counters clear with the run's first slot and the ABORT
  ends the run before it is sent. Only two hosts writing in consecutive cycles
  can reach this cycle, because one APB host needs at least three cycles per
  transfer. The unit bench of the sequencer (``abort_at_1``) checks that no
  slot follows such an ABORT.
