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
* The port budgets take the clock edge at every unit's clock port as the
  same. The clock tree above the units is not laid out, so its skew is in no
  budget, for maximum or minimum delays. A layout of the whole block would
  have to balance the unit clock ports or take the skew out of the budgets.

Layout
======

* The layout top with its eight macros is not placed (README, Layout), so
  the wires between units, the clock tree above them and the placement of
  the macros are in no layout. The port budgets stand for them (see Timing).
* The outputs of ``cmb_reset`` have the least hold margin of any layout, at
  the fast corner against the 4 % minimum output delay (README, Layout,
  ``make pnr-cmb_reset``).

Gate level
==========

* Verilator 5.052 cannot run the flow's models of the ASAP7 flops. It turns
  the table primitive of a flop into a process that writes the flop state
  with a blocking assignment at the clock edge, and its schedule can run that
  process before another flop on the same edge reads the state. In a shift
  register of eight DFFHQx4 cells joined by BUFx2 cells, a pulse reaches the
  second flop on the same edge as the first, one cycle early, while Icarus
  moves it one stage per cycle. ``make gate-verilator`` therefore uses flop
  models of its own with nonblocking assignments (Verification, Gate level).

Test results
============

* The campaign faults that the built-in set misses (README, Measured
  results) are all idempotent coupling faults between neighboring bits of
  one word on instances without column mux, which solid and checkerboard
  backgrounds cannot sensitize. test-campaign-model prints them.
* Retention faults are not in the campaign, because the built-in set has no
  pause. The model tests cover them with programs that pause.
* test-trans-abort and test-trans-abort-groups know the cycle in which a TAP
  ABORT is accepted only to a window of about nine cycles, calibrated from a
  TAP START, so the TAP cases check the point where issue stops within that
  window and measure the held-ABORT bound from its earliest cycle. The APB
  cases are exact.
* The ABORT sweeps of test-trans-abort and test-trans-abort-groups run on
  memories without faults except the sweep across the end of a test pass,
  and the core resets of test-trans-reset fall in mid-element. The start and
  end of the content-lost mark are not swept cycle by cycle at the top
  (unit-wrap checks them against its own reference).
* The reference model counts slots, not cycles. Idle slots between elements
  and the pipeline latency are not modelled, so an ABORT timed in cycles is
  mapped to a slot with a margin, and the cycle budget is checked against the
  specification's bound only.
* On the layout top the start content of test-trans-pnr is written and read
  back through the functional ports, because its macros are not harness
  memory models, so memory accesses are not counted there.
* The wrapper bench checks the test-pass write against the read before it
  at a turnaround of exactly G slots only.
* The memory model keeps the check bits of an ECC instance per port
  address, so a repair applied after start content was loaded keeps the old
  check bits of the replaced word. No transparent test applies a repair
  between loading content and the run.
* The sequencer's unit bench runs the default and max builds only. The
  option-off sequencer is covered by lint, elaboration, the no-transparent
  variant at the top and an assertion that no transparent run starts.
* ``scripts/coverage.sh`` merges the counts of a suite that failed and still
  reports its line and branch figures.

CI
==

* CI aims at half an hour on eight cores and took 1,738 s there (README,
  CI). Its 182.9 CPU minutes, 103.6 of them in the tests, mean a two-core
  machine needs about an hour and a half, within the two-hour stop but far
  from the aim. Two cores were not measured.

Formal
======

* The replay task of the seq proof (BMC of depth 20) is the longest task of
  the formal stage. On two cores of a loaded machine it took 88 to 150 s, and
  189 to 469 s with two busy processes beside it, within the 900 s time-out.
  Its time roughly doubles with each cycle of depth, so the bound cannot grow
  much (Verification, Formal proofs).

* The rule that no error arises in a test pass is proved only within 20
  cycles of reset (the replay task of the seq proof, in which a test pass
  reaches at most its sixth instruction). The unbounded prove task assumes
  it, because its microcode store returns any word on every read. Longer
  test passes are checked by the sequencer's bench and assertions.

Mutants
=======

* Of the 13 rows drawn for transparent runs over the files of the sequencer,
  wrapper and register file, only M62, M63, M67, M69 and M73 sit on
  transparent logic, because the draw takes lines from whole files. The
  state tracking, rule checks, held ABORT and turnaround of the sequencer
  and the signature compare of the wrapper have no row of their own. A draw
  on ``cmb_wrap_trans.sv`` alone, whose lines are all new, would add rows on
  the wrapper side.
* Mutant M67 (the test-pass write flag of the wrapper held out of reset) is
  killed only by the assertion ``a_write_after_its_read`` in the first cycle
  after reset, not by a data check.

* The eqy proofs of the wrapper mutants M18 and M23 cover instances 0, 2
  and 6 of the default build (read latencies 1, 3 and 2). The other instances
  differ from these in data-path parameters only and are not proved.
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

* A transparent run on an ECC instance keeps the ECC bypass off, so a fault
  that flips a single bit of a word is corrected by the memory and not seen.
  Transparent March C- also misses coupling faults whose two cells need a
  pair of values that the start content does not give, and write disturb
  faults. Its detection of the campaign faults is in the README (Measured
  results, test-trans-campaign-model).

* Two to four flipped bits inside the span of an interrupted segment are not
  flagged as corrupt. The load skips that span without reading it, and
  FUSE_STATUS flags the segment as interrupted. The segment is never applied,
  so no wrong repair results. The fuse target's images with flips are
  complete images.
* Valid segment headers differ in at least six bits, so five or more flipped
  bits in one header can still turn it into another valid header. A longer
  length whose commit position is blank then hides a complete segment as
  interrupted, and that segment is not applied. The fuse target asks for two
  to four flipped bits, which never do this.
* A load rotation waits one cycle for each record of an instance without
  spares, on top of ``CHAIN_LEN`` + 4 cycles. The rotation bound of
  ``CHAIN_LEN`` + 16 therefore holds for up to 12 such records in one fuse
  segment. Only a hand-made image has them, because PROGRAM never writes a
  record for an instance without spares, and no build has more than 8.
* The specification gives no PC for an error 6 of a built-in algorithm whose
  entry point is not 0, for an ABORT in the cycle of an error, between
  groups, after the last test pass of a transparent run or in the hand-over
  to a retest pass, and for an ABORT before the first fetch of a built-in
  run. test-pc-width checks none of these.
* The specification does not say which header position FUSE_IMAGE holds
  after a scan that stops at a partial header or commit word, nor whether
  a failed PROGRAM changes ``RA_STATUS.valid``. A commit position with one
  set bit counts as blank, so a PROGRAM cut after the first pulse of its
  commit word leaves a segment that the next load skips and RECOVER cannot
  complete.
* The specification does not bound the cycle in which an access that waited
  through a reset is served, nor the delay from the release of a power-on
  reset to the first fuse sense strobe. test-top expects the access R cycles
  after the release, reading "performed normally once the core is out of
  reset" with the fixed latency, and allows the strobe up to ``FUSE_SENSE``
  + 1 cycles.
