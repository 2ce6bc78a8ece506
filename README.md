# Coesfeld-MBIST

The version field of the ID register reads release 1.0 (ID 0x434D4210). The sources also hold
transparent runs beyond that release, in which March tests live memories, leaves every word as
it found it and checks the result by signatures.

Coesfeld-MBIST is a programmable memory built-in self-test and repair block in SystemVerilog.
One microcoded controller tests up to 32 SRAM instances of mixed shapes, each up to 64K words
by 144 bits, through per-instance wrappers that walk their own address space, expand the
background through their own scramble tables and compare the read data in a pipeline. Fails
are logged with stop and resume, each instance's redundancy analysis works out a repair for up
to four spare rows and two spare columns, a serial chain applies it, and a fuse controller keeps
it in a one-time-programmable array and loads it at power-on. ROMs are checked by a MISR
signature. Access is through an IEEE 1149.1 TAP and an APB4 slave onto one register file.

```
 TCK domain              core clock (450 MHz)
 +------------+  4-phase  +----------+    +-------------+    +-------------+
 | TAP, IR,   |<--------->| register |<-->| sequencer   |--->| broadcast   |
 | REGACC DR  |  bridge   | file     |    | ucode store |    | fabric      |
 +------------+           |          |    | alg ROM     |    | root hold   |
 +------------+           |          |    +------^------+    +--+-------^--+
 | APB4 slave |<--------->|          |<-->| scheduler |         |slots  |fail flags, hold
 +------------+           +--+-------+    +-----------+    +----v-------+--+
                             |    ^                         | memory wrapper |--> SRAM i
      +----------------------+    |                         | x N (counters, |
      |               +-----------+-----+    records        | background,    |<-- functional
      |               | fail collector, |<------------------| mux, compare,  |    port i
      |               | 16-record log   |                   | fail FIFO,     |
      |               +-----------------+                   | applied repair)|
      |                                                     +-------^--------+
      |   +--------------------+  serial data, command tree +-------+--------+
      +-->| chain controller,  |--------------------------->| analysis and   |
      |   | window, verdicts   |<---------------------------| chain segment  |
      |   +---------^----------+  verdict, valid, busy      | x N, beside    |
      |             | records                               | each wrapper   |
      |   +---------+----------+                            +----------------+
      +-->| fuse controller    |<--> fuse macro
      |   +--------------------+
      +-->| ROM wrapper x R,   |--> ROM r
          | MISR               |
          +--------------------+
```

The specification is `doc/interface.rst`. The hold protocol of fail capture is in
`doc/hold_protocol.rst`, the review table in `doc/design_review.rst`, verification in
`doc/verification.rst`, the synthesis note in `syn/timing.rst` and the open items in
`doc/known_issues.rst`. Software uses `include/cmb_regs.h`.

## Features

- TAP with BYPASS, IDCODE and a register-access instruction with a 44-bit data register, and a
  four-phase bridge that never invents or repeats a request across a one-sided reset. TRST
  clears the controller, the IR and the bridge's TCK handshake state without a TCK edge, so no
  order between TRST and the core resets is needed and TCK may stay still at power-up.
- APB4 slave and register file with round-robin arbitration between the two masters. Register
  access is pipelined: every unit that owns registers takes the request into a register and
  answers from one at a fixed latency, one access is in flight at a time, and an APB transfer
  has R = 3 + 2 x FABRIC_LAT wait states (5 in the default build).
- Sequencer with a 64-entry loadable microcode store and a ROM holding March C-, March RAW,
  a checkerboard test and a 2^i address-decoder pass. Elements with up to eight operations,
  direction, order, linear, complement and 2^i addressing, hammer writes, background loops
  over eight patterns, nested repeats, retention pauses up to 2^32 cycles, a step budget and
  error codes for every illegal case.
- Scheduler that forms groups within a toggle budget off the start path.
- Fixed-latency broadcast fabric with one registered hold at the root.
- Memory wrapper per instance: own bank, row and column counters with non-power-of-two
  rows, physical backgrounds through bit and column scramble tables, registered stimulus,
  expected-data pipeline for read latency 1 to 3, pipelined 144-bit compare, byte masks and
  ECC bypass, saturating fail counter, a fail FIFO of W + P entries (17 in the default build,
  19 in max) with a registered hold request, and the applied repair register.
- Fail capture: collector with a vector FIFO, 16-record log, saturating overflow counter,
  count mode and stop on the Nth fail with resume, so that a stopped run sees the same memory
  operations and fails as a straight one. Pops reach the wrappers through a registered fan-out,
  the popped entry returns up a registered OR tree, and FAIL_COUNT reads return through a tree
  of their own, so nothing wider than one record enters the centre and every wrapper output
  leaves a register.
- Redundancy analysis per instance: must-repair on accumulated distinct cells, a fault store of
  2 x spare rows x spare columns entries, seeding from the applied repair, and a sequential
  exhaustive search after the group ends that never delays the run's done.
- Serial repair chain: one segment beside each wrapper holding only the spares of its instance,
  a registered command tree with one fixed latency, CAPTURE, SHIFT, REPLACE and UPDATE through a
  window, a chain-valid state that refuses UPDATE after a core reset, and repair-and-retest runs.
  Only single bits and the serial data pass between an instance and the controller.
- Fuse controller: Hsiao (39,32) words, CRC-32C per segment, a length check in each segment
  header, append-only programming with read-back and re-pulses, power-on load with retries,
  RECOVER after an interrupted program. A segment cut before its commit word is skipped
  whatever it holds, so a failed append leaves the segments before it applied.
  The load streams each fuse segment into the chain in one rotation, and PROGRAM takes its
  records from the chain as it rotates.
- ROM test: parallel address sweeps of every selected ROM into 32-bit MISRs.
- Transparent runs (`MODE.transparent`): each group runs a prediction pass of compare reads
  only and then the whole program as a test pass, with data relative to the content each word
  held at the start. Each wrapper keeps a content register and one 32-bit MISR per 32-bit lane
  for each pass, ANDed with the byte compare mask, and compares them at the end of the test
  pass. The sequencer checks the program rules (every element begins with a read, every read
  matches the tracked memory state, the state is restored at every loop boundary and END)
  before any write, inserts G idle slots between a read and the write after it at the same
  address, holds an ABORT in the test pass until the memory is restored, and the built-in
  transparent March C- is selectable like the other algorithms. A core reset in a test pass
  sets a sticky content-lost bit per instance.
- Repair, diagnostics, ROM test, APB and transparent runs can each be left out by a top-level
  parameter.

## Builds

| build | file list | contents |
|---|---|---|
| default | `rtl/cmb_default.f` | 8 SRAMs (8 to 144 bits, 256 to 8192 words, non-power-of-two rows, latency 1 to 3, ECC, byte write, 0 to 4 spare rows, 0 to 2 spare columns), 1 ROM, every option |
| lean | `rtl/cmb_lean.f` | 3 SRAMs, every option left out |
| max | `rtl/cmb_max.f` | 32 SRAMs, one of them 64K x 144, 4 ROMs |
| pnr | `rtl/cmb_pnr.f` | 8 SRAMs in the four shapes of the ASAP7 fakeram macros, without spares, and no ROM test. The layout top `cmb_pnr_top` carries the eight macros and is tested with behavioral models of them in `dv/tb/pnr`. |

Each build's list names the common package and its own configuration package, then includes
`rtl/cmb_units.f`, the one list of unit sources. That list is read with `-F`, so its paths are
relative to `rtl/`. The primitive `cmb_rf_1r1w` returns read data in the cycle after `i_re`, and
a read of the word written in the same cycle returns the old word.

The default build is also linted, elaborated and tested with each of `HAS_REPAIR`, `HAS_DIAG`,
`HAS_ROM`, `HAS_APB` and `HAS_TRANSPARENT` set to 0 by parameter override (variants
`no-repair`, `no-diag`, `no-rom`, `no-apb`, `no-transparent`).

## Build and test

Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, g++, Python 3 and OpenOCD are
needed, and ccache is used where it is installed. `.ci/run` installs OpenOCD and ccache from the
Debian packages when they are missing. The targets outside CI also need the OpenROAD flow
scripts with ASAP7 (in `FLOW_HOME`), Icarus Verilog and rumur. The test models and harness
objects compile through ccache in `build/ccache`, so a mutant copy recompiles only what its
changed line reaches.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build and option variant |
| `make elab` | Yosys reads every build and variant and fails on latches, loops, undriven or multiply driven nets |
| `make test` | every unit testbench, the model tests, the top-level tests of every build and variant and the fault campaign, ending with one `N passed, N failed` line |
| `make mutants` | the mutant table, each planted fault applied to a copy and run against its test |
| `make formal` | SymbiYosys proofs of the units' ordering and handshake properties |
| `make coverage` | line and branch coverage of the RTL and the cover points of the test plan, from a subset of the top-level suites |
| `make model` | the Murphi model of the hold protocol (Debian package rumur), outside CI |
| `make synth` | ASAP7 synthesis and post-synthesis timing of the default and max builds (`make synth-default`, `make synth-max`), outside CI |
| `make synth-pnr` | synthesis and post-synthesis timing of the layout top with its eight macros, outside CI |
| `make pnr` | OpenROAD flow on ASAP7 unit by unit (see below) and `scripts/pnr_report.py` over its reports, outside CI |
| `make xcheck`, `make gate` | March C- on one macro (`xcheck`) or all eight (`gate`) of the synthesized layout top in Icarus, started from X, with every control output checked after reset, outside CI. `xcheck` runs once with TCK running and once with TCK still from power-up |
| `make xcheck-rtl` | the two `xcheck` runs on a Yosys elaboration of the RTL instead of the netlist, outside CI |

`.ci/run` runs lint, elab, `make test`, `make mutants`, `make formal` and `make coverage`, with
formal beside the tests, and prints the wall time and CPU minutes of each stage and the peak disk
use. Every suite, bench, proof and stage is judged from its count line and its exit status, and
each has a wall-clock limit (Verification, CI).

On the current sources one run from a fresh clone with an empty HOME on the eight cores of this
machine, with nothing else running, passed 5,317 of 5,317 checks in 1,738 s (182.9 CPU minutes).
Lint and elab passed 19 of 19 (36 s), the tests 5,204 of 5,204 (898 s, 103.6 CPU minutes),
formal 24 of 24 beside them (239 s), coverage 3 of 3 (14 s) and the mutant stage 67 of 67
(789 s, 69.4 CPU minutes). Two cores were not measured.

## Layout

The layout top of the pnr build (`cmb_pnr_top`, eight fakeram macros in four shapes) is about
twice as large as what routes in this machine's memory (cell count in Synthesis and timing,
Results), so `make pnr` lays the block out unit by unit from the same `syn/config.mk` and
`syn/constraints.sdc`, with `i_clk` at 450 MHz, TCK at 50 MHz and separate minimum and maximum
delays on every port. The eight-macro top is synthesized and timed whole (`make synth-pnr`).

`make pnr` was run unit by unit on the current RTL and constraints. The port budgets of
`syn/constraints.sdc` leave each unit only its own share of the period at every port. Between
units a driver holds its outputs for 4 % of the period after the clock edge, which its own hold
check enforces, and the receiver takes that as its minimum input delay, so the minimum budgets
add up like the maximum ones (see `syn/timing.rst`). `cmb_reset` holds the two reset
synchronizers, so the reset release is timed in every layout. The reset column gives the worst
slack of the release paths, setup at the slow corner and hold at the fast corner, from the reset
ports of each unit and, in `cmb_reset`, from the last synchronizer flops to its outputs.

All sixteen units routed with no DRC violation and no negative slack at either corner, and
`scripts/pnr_report.py` passed each one, so `make pnr` passes. The least setup margin at the slow
corner is in `cmb_sequencer`. The least hold margin at the fast corner is in `cmb_reset`, whose
outputs must hold for the driver's 4 % share, and at the slow corner in `cmb_regfile`.

| unit | cells | area (µm²) | utilization | WC setup / hold (ps) | BC setup / hold (ps) | reset release, WC setup / BC hold (ps) | DRC | routed signal nets | make target |
|---|---|---|---|---|---|---|---|---|---|
| cmb_reset | 30 | 2.9 | 72.1 % | +220.7 / +101.8 | +339.2 / +4.6 | +220.7 / +4.6 | 0 | 19, none unrouted | `make pnr-cmb_reset` |
| cmb_sequencer | 20,377 | 3,030.8 | 41.5 % | +56.6 / +28.6 | +244.7 / +36.3 | +1,035.0 / +52.3 | 0 | 19,228, none unrouted | `make pnr-cmb_sequencer` |
| cmb_scheduler | 1,372 | 179.2 | 42.3 % | +153.2 / +14.2 | +307.7 / +37.7 | +1,239.0 / +60.7 | 0 | 1,232, none unrouted | `make pnr-cmb_scheduler` |
| cmb_collector | 30,634 | 4,274.3 | 43.0 % | +63.4 / +56.4 | +233.8 / +24.1 | +1,089.6 / +70.8 | 0 | 29,334, none unrouted | `make pnr-cmb_collector` |
| cmb_regfile | 3,286 | 422.4 | 45.9 % | +135.6 / +6.9 | +296.3 / +40.7 | +1,070.5 / +51.7 | 0 | 3,318, none unrouted | `make pnr-cmb_regfile` |
| cmb_tap_access | 1,329 | 179.0 | 44.4 % | +189.4 / +51.9 (TCK +3,729.9 / +59.6) | +324.3 / +20.6 (TCK +3,875.8 / +27.5) | +1,198.4 / +77.9 | 0 | 1,202, none unrouted | `make pnr-cmb_tap_access` |
| cmb_apb_slave | 434 | 46.1 | 59.5 % | +207.4 / +33.9 | +336.8 / +9.7 | +633.6 / +64.1 | 0 | 455, none unrouted | `make pnr-cmb_apb_slave` |
| cmb_fabric | 2,435 | 387.3 | 49.7 % | +164.4 / +7.2 | +308.6 / +32.1 | +1,096.2 / +63.3 | 0 | 2,252, none unrouted | `make pnr-cmb_fabric` |
| cmb_fuse_ctrl | 8,635 | 1,162.5 | 41.9 % | +157.2 / +27.0 | +299.3 / +39.7 | +570.6 / +48.5 | 0 | 8,173, none unrouted | `make pnr-cmb_fuse_ctrl` |
| cmb_repair_ctrl | 1,238 | 152.6 | 52.2 % | +170.7 / +15.7 | +317.7 / +25.2 | +1,243.9 / +64.3 | 0 | 1,310, none unrouted | `make pnr-cmb_repair_ctrl` |
| cmb_chain_ctrl | 1,377 | 171.7 | 44.0 % | +151.8 / +9.6 | +306.2 / +36.9 | +1,346.7 / +66.3 | 0 | 1,265, none unrouted | `make pnr-cmb_chain_ctrl` |
| cmb_chain_tree | 208 | 28.2 | 51.8 % | +209.9 / +29.6 | +338.3 / +8.6 | +1,399.0 / +82.7 | 0 | 159, none unrouted | `make pnr-cmb_chain_tree` |
| cmb_wrapper_0 | 9,610 | 1,349.4 | 43.4 % | +68.8 / +24.7 | +251.3 / +23.5 | +1,117.0 / +50.4 | 0 | 9,315, none unrouted | `make pnr-cmb_wrapper_0` |
| cmb_wrapper_3 | 7,428 | 1,065.2 | 42.9 % | +111.9 / +22.0 | +275.6 / +27.5 | +1,168.1 / +48.5 | 0 | 7,283, none unrouted | `make pnr-cmb_wrapper_3` |
| cmb_wrapper_5 | 14,990 | 2,084.3 | 43.1 % | +79.4 / +33.3 | +256.6 / +27.8 | +1,096.2 / +53.0 | 0 | 14,568, none unrouted | `make pnr-cmb_wrapper_5` |
| cmb_wrapper_7 | 11,744 | 1,642.1 | 43.2 % | +72.4 / +27.0 | +253.5 / +24.3 | +1,167.0 / +60.5 | 0 | 11,387, none unrouted | `make pnr-cmb_wrapper_7` |

Cells are standard cells after layout, utilization is cell area over core area, and the slacks
are the worst paths captured by each clock at each corner, from `scripts/pnr_report.py` over the
flow's reports.

## Measured results

The target column gives the specification's figure where one is stated, and the last column
names the target that measured each figure.

| figure | target | measured | make target |
|---|---|---|---|
| March C- on instance 0 alone (4,096 words), RUN_CYCLES | at most 10N + 64 = 41,024 | 40,979 | `make test` (test-top) |
| March C- on instances 0 to 3 in one group (4,096, 2,048, 1,024 and 512 words) | deepest alone + 64 = 41,043 | 40,979 | `make test` (test-top) |
| March C- with fails logged, alone and in the group | 41,024 and 41,047 | 40,983 and 40,981 | `make test` (test-diag) |
| March C- in count mode on the 4,096-word instance returning garbage on every read (20,480 failing reads) | at most 10N + 64 = 41,024 | 40,981 | `make test` (test-harden) |
| March C- on 4,096 words, sequencer alone, default and max builds | at most 41,024 | 40,978 and 40,979 | `make test` (unit-seq) |
| March C- on the 64K x 144 instance of the max build with four small ones | none stated (10N + 64 would be 655,424) | 655,380 | `make test` (test-max-big) |
| March C- on the other 31 instances of the max build in one group (deepest 12,800 words) | none stated (10N + 64 would be 128,064) | 128,020 | `make test` (test-max-all) |
| March C- on the eight fakeram models of the layout top (deepest 2,048 words) | at most 10N + 64 = 20,544 | 20,499 | `make test` (test-pnr) |
| transparent March C- on instance 0 alone (4,096 words, G = 4), RUN_CYCLES | at most (5 + 9 + 4G) x N + 128 = 123,008 | 122,902 | `make test` (test-trans) |
| transparent March C- on instances 0, 2, 3 and 6 in one group (4,096, 1,024, 512 and 256 words, read latencies 1, 3, 1, 2) | deepest alone + 128 = 123,030 | 122,902 | `make test` (test-trans) |
| transparent March C- from random contents on the campaign's 5,000 faults, against March C- | every fault March C- detects is detected, except the classes the specification lists | 3,767 detected (75.34 %) against 3,990 (79.80 %) for March C-, every miss in a listed class and printed | `make test` (test-trans-campaign-model) |
| RTL against the model and an access-by-access prediction on the same 5,000 faults (signatures of every lane, final contents, STEPS, cycle budget) | every run agrees | 157 of 157 runs agree | `make test` (test-trans-campaign) |
| fault-free transparent runs from random contents on every build and variant with the option, and a loaded program with every background, a loop, a repeat and a pause | every word back at its start value, signatures equal | every word restored and signatures equal on the default, max and pnr builds and the four option variants | `make test` (test-trans, test-trans-max, test-trans-pnr, test-trans-option-*) |
| built-in set on 5,000 single- and two-cell static faults | at least 99 % | 99.84 % (4,992 detected, the 8 misses printed) | `make test` (test-campaign-model) |
| RTL against the reference model on the same 5,000 faults in 157 runs, plus 8 microcode runs | every run agrees | 165 of 165 agree | `make test` (test-campaign) |
| replay equivalence, with stop-and-resume records against the model's fail list and a straight run that logs 16 and counts the rest | every map agrees | 250 of 250 maps (200 default, 50 max) | `make test` (test-diag-replay-a, test-diag-replay-b, test-diag-max) |
| redundancy analysis, 2,000 random maps per spare configuration (rows 0 to 4 by columns 0 to 2) | at least 98 % of exhaustively repairable maps repaired, no unrepairable map declared repaired | 100 % in all 15 configurations, no false repair, every word covers its map | `make test` (unit-ra) |
| redundancy analysis search time after the group ends, 4 spare rows and 2 spare columns | the specification's bound of 176 cycles | 176 cycles | `make test` (unit-ra) |
| fuse images with one flipped bit in every word (1 to 8 segments) | every image reads back exactly | 320 of 320 applied exactly | `make test` (test-fuse-load) |
| fuse images with 2 to 4 flipped bits in one word, or spread with at least 2 in one word | every image flagged | 1,656 and 192 images, every one flagged and none applied | `make test` (test-fuse-load-word, test-fuse-load) |
| ROM run on the default build's 1,024-word ROM, RUN_CYCLES | none stated | 1,040 | `make test` (test-rom) |
| SymbiYosys proofs in `formal/` (FIFO, register file, fuse port, bridge, collector, hold path at two and nine wrappers, fabric, count and record trees, step budget and transparent passes of the sequencer, fuse load walk, serial chain), each property also run as SVA in a Verilator bench | every proof passes | 12 of 12 proved and 12 of 12 benches passed on the current sources (the sequencer's rule that no error arises in a test pass to a depth of 20 cycles only) | `make formal` |
| mutant table, 67 active rows of 83 (planted faults, the retired rows keep their reason) | every one killed or proved equivalent, at most two waived | 62 killed, 4 proved equivalent by eqy (M03, M18, M23, M39), 1 waived with its qualified proof (M11) | `make mutants` |
| coverage of `rtl/` over a subset of the top-level suites (Verilator line and branch points) | 90 % of lines and of branches, every cover point hit | 97.9 % of line points (777 of 794), 96.3 % of branch points (909 of 944), 35 of 35 cover points hit, counted from the end of the first reset | `make coverage` |
| hold protocol model, 2 wrappers with registered holds and the pop-to-record latency | no error, no deadlock | no error, every state reaches idle (states and time in Fail capture hold protocol, Results) | `make model` |
| default and max builds and the layout top after synthesis, worst setup slack at the slow corner and hold slack at the fast corner | 0 or more | no negative slack in any of the three (cells and slacks in Synthesis and timing, Results) | `make synth-default`, `make synth-max`, `make synth-pnr` |
| March C- on macro 3 (64 words) of the synthesized layout top in Icarus, started from X, once with TCK running and once with TCK still and TRST low from power-up | every control output known on leaving reset, RUN_CYCLES at most 10N + 64 = 704 | 51 of 51 checks in each run, every control output known by cycle 1 of the reset, RUN_CYCLES 659 | `make xcheck` |
| March C- on all eight macros of the synthesized layout top in Icarus, started from X | the same, RUN_CYCLES at most 10N + 64 = 20,544 | 51 of 51 checks, RUN_CYCLES 20,499, no fail, every control output known by cycle 1 of the reset | `make gate` |
