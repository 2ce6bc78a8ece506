============
Known issues
============

Each line gives the item and its reason. Items are removed when the work
lands and its tests pass.

Timing
======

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
  before the reset synchronizer output is known. Most suites count them from
  the end of the first reset, but the build and layout suites count them
  from the start, so an assertion over state that is random before the first
  reset also requires the reset to have been high in the previous cycle.
