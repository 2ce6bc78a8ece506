# Coesfeld-MBIST

Coesfeld-MBIST is a programmable memory built-in self-test block in SystemVerilog. One
microcoded controller tests up to 32 SRAM instances of mixed shapes, each up to 64K words by
144 bits, through per-instance wrappers that walk their own address space, expand the
background through their own scramble tables and compare the read data in a pipeline. Access
is through an IEEE 1149.1 TAP and an APB4 slave onto one register file.

```
 TCK domain              core clock (450 MHz)
 +------------+  4-phase  +----------+    +-------------+    +-------------+
 | TAP, IR,   |<--------->| register |<-->| sequencer   |--->| broadcast   |
 | REGACC DR  |  bridge   | file     |    | ucode store |    | fabric      |
 +------------+           |          |    | alg ROM     |    | root hold   |
 +------------+           |          |    +------^------+    +--+-------^--+
 | APB4 slave |<--------->|          |<-->| scheduler |         |slots  |fail flags
 +------------+           +----------+    +-----------+    +----v-------+--+
                                                           | memory wrapper |--> SRAM i
                                                           | x N (counters, |
                                                           | background,    |<-- functional
                                                           | mux, compare)  |    port i
                                                           +----------------+
```

The specification is `doc/interface.rst`. The hold protocol of fail capture is in
`doc/hold_protocol.rst`, the review table in `doc/design_review.rst`, verification in
`doc/verification.rst` and the open items in `doc/known_issues.rst`. Software uses
`include/cmb_regs.h`.

## Features

Working and tested in this tree:

- TAP with BYPASS, IDCODE and a 44-bit register-access instruction, asynchronous TRST, and a
  four-phase bridge that never invents or repeats a request across a one-sided reset.
- APB4 slave and register file with round-robin arbitration between the two masters.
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
  ECC bypass, saturating fail counter.

Not built yet, with their registers answering an error and their outputs idle: fail log with
stop and resume, redundancy analysis, repair chain, fuse controller and ROM test. See
`doc/known_issues.rst`.

## Builds

| build | file list | contents |
|---|---|---|
| default | `rtl/cmb_default.f` | 8 SRAMs (8 to 144 bits, 256 to 8192 words, non-power-of-two rows, latency 1 to 3, ECC, byte write), 1 ROM, every option |
| lean | `rtl/cmb_lean.f` | 3 SRAMs, every option left out |
| max | `rtl/cmb_max.f` | 32 SRAMs, one of them 64K x 144, 4 ROMs |
| pnr | `rtl/cmb_pnr.f` | 8 SRAMs in the four shapes of the ASAP7 fakeram macros used for layout |

## Build and test

Verilator 5.052, slang, Yosys with read_slang, eqy, g++, Python 3 and OpenOCD are needed. `.ci/run`
installs OpenOCD from the Debian packages when it is missing.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build |
| `make elab` | Yosys reads every build and fails on latches, loops, undriven or multiply driven nets |
| `make test` | every unit testbench, the model tests, the top-level tests of the default, lean and max builds and the fault campaign; ends with `N passed, N failed` |
| `make mutants` | the mutant table, each planted fault applied to a copy and run against its test |
| `make model` | the Murphi model of the hold protocol (Debian package rumur) |
| `make synth` | ASAP7 synthesis and post-synthesis timing of the default and max builds |

`.ci/run` runs lint, elab, `make test` and `make mutants`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| March C-, instance 0 alone (4096 words), RUN_CYCLES | at most 10N + 64 = 41,024 | 40,978 | `make test` (test-top) |
| March C-, instances 0 to 3 in one group | deepest alone + 64 = 41,042 | 40,978 | `make test` (test-top) |
| March C- on 4096 words, sequencer alone | at most 41,024 | 40,977 | `make test` (unit-seq) |
| March C- on the 64K x 144 instance of the max build with four small ones | none stated (10N + 64 would be 655,424) | 655,395 | `make test` (test-max) |
| March C- on the other 31 instances of the max build in one group (deepest 12,800 words) | none stated (10N + 64 would be 128,064) | 128,035 | `make test` (test-max) |
| built-in set on 5,000 single- and two-cell static faults | at least 99 % | 99.84 % (8 misses, printed) | `make test` (test-campaign-model) |
| RTL against the reference model, same 5,000 faults in 157 runs plus 8 microcode runs | every run agrees | 165 of 165 agree | `make test` (test-campaign) |
| RTL against the reference model on every instance of the default, lean and max builds (built-ins, loaded programs, groups, byte masks) | every count agrees | all agree | `make test` (test-top-model, test-lean, test-max) |
| worst setup slack at 450 MHz, slow corner, after synthesis | 0 or more | +752 ps (default), +764 ps (max) | `make synth` |
| hold protocol model, 2 wrappers | no error, no deadlock | 2,217,053 states, no error | `make model` |
| mutants (30 one-line faults in the tested units) | every one killed or proved equivalent, at most two waived | 26 killed, 3 proved equivalent by eqy, 1 waived | `make mutants` |

Layout (`make pnr`), coverage, formal proofs and the gate-level start-from-X check have not
been run yet.
