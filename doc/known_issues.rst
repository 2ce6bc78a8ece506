============
Known issues
============

Each line gives the item and its reason. Items are removed when the work
lands and its tests pass.

Checks not run yet
==================

* ``make pnr`` (layout of the pnr build with the ASAP7 fakeram macros) and the
  gate-level start-from-X check in Icarus have not been run. Synthesis and
  post-synthesis timing (``make synth``) were run, see ``syn/timing.rst``.
* The pnr build has no top-level run. It is linted, elaborated and
  synthesized.
* The bridge's handshake levels leaving reset from X have been shown in RTL
  simulation with random initial values only, because the gate-level check
  has not been run.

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

Limits of the specification
===========================

* Two to four flipped bits inside the span of an interrupted segment are not
  flagged as corrupt. The load skips that span without decoding it (only the
  search for the commit constant reads it), and FUSE_STATUS flags the segment
  as interrupted. The segment is never applied, so no wrong repair results.
  The fuse target's images with flips are complete images.
* ABORT in the few cycles of the retest hand-over (capture and update after
  the analysis is valid) cannot be reached from a host, so it is not tested.
  The hand-over stops on an accepted ABORT in the same cycle by design.
* Assertions can fire in the first two cycles from random initial state,
  before the reset synchronizer output is known. The suites that check
  assertions count them from the end of the first reset.
* An ABORT accepted in the few drain cycles of a run with ``INST_SEL`` = 0
  ends it with both ``aborted`` and error 6. ``RA_STATUS.valid`` then rises
  for one cycle and falls again, because the aborted rule wins. No test
  covers this case.
