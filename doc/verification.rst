============
Verification
============

We verify the block at two levels. The hardest units (TAP with its bridge,
sequencer, memory wrapper, redundancy analysis) and the small control units
(register file, scheduler, fabric) have testbenches of their own, run in
Verilator with assertions on. The whole block runs in a C++ Verilator harness
with bus-functional models and behavioral memories, against a transaction-level
reference model. Expected values come from the testbenches' own computations
or from the reference model, never from the design.

Every suite prints ``PASS name`` or ``FAIL name`` per case and ends with one
``N passed, N failed`` line. A suite that crashes or prints no count line is
counted as a failure. Seeds are fixed, and the harness starts every register
from random values (Verilator ``--x-initial unique`` with reset mode 2).

Harness
=======

``dv/tb/cmb_tb_top.sv`` instantiates ``cmb_top`` and exports DPI functions that
return the build's instance table, so one harness serves every build and the
campaign configuration. ``dv/tb/cmb_harness.cpp`` runs i_clk at 2,222 ps and
TCK at 20,000 ps on one picosecond time line, so the two clocks drift against
each other. It contains:

* a TAP model that follows the host timing rules of the specification (at
  least 8 TCK between an Update-DR that launches a request and the capture
  that reads it, polling with ``valid`` = 0 while ``pending`` is set);
* an APB4 master that waits for PREADY and reports PSLVERR;
* a fuse macro model with word read and bit programming at the programmed
  sense and pulse widths, weak bits that need more than one pulse, stray set
  bits, power cuts after any pulse, and counters for every violation of the
  port timing rules (sense and program together, address or bit changing
  during an operation, short pulses, no idle cycle between operations);
* a remote_bitbang server on 127.0.0.1 with bounded run time, used by the
  OpenOCD test;
* one behavioral memory per SRAM port and a ROM model with full-width data
  and injectable faults (flipped bit, stuck data bit, decoder alias).

``Harness::reset_all`` waits for the power-on repair load to end, because
START is refused while it runs. Assertions can fire in the first two cycles
from random state, before the reset synchronizer output is known, so the
suites that check assertions count them from the end of the first reset.

Memory models
-------------

``dv/model/cmb_mem_model.h`` models each instance at cycle level (read
latency, ECC with its bypass, spare rows and columns from the repair word) and
at transaction level for the reference model. Faults are written in the (S, F)
notation of the thesis "Microprogrammed RAM BIST" (section 2.2), one per line,
with the syntax given in the header. It covers stuck-at, transition,
stuck-open, read disturb, deceptive destructive read, write disturb,
retention, state, idempotent and inversion coupling, and address-decoder
faults including the open fault. ``dv/tests/cases/faults.txt`` lists worked
examples.

Reference model
---------------

``dv/model/cmb_ref_model.cpp`` executes a program from the microcode store or
its own transcription of the built-in algorithms against the same memory
objects. It follows the specification slot by slot: element length from the
group, per-instance address sequences, backgrounds through the scramble
tables, hammer writes, loops, LFSR, pauses, errors and step budget, and the
scheduler's groups. It predicts every instance's FAIL_COUNT, INST_FAIL, the
error code and STEPS, and the ordered fail list of a run (instance, address,
failing bits, tag and background in slot order, then instance order) with the
log registers in count and stop mode. Cycle counts are not predicted; they are
measured against the targets.

``dv/model/cmb_ra_model.cpp`` holds an exhaustive repairability check written
from first principles and a model of the specified analysis that predicts the
verdict and the repair word. ``dv/model/cmb_fuse_image.cpp`` is an
independent Hsiao (39,32) codec, CRC-32C, image builder and load model,
checked against the worked example and the CRC check value of the
specification.

Suites
======

.. list-table::
   :header-rows: 1

   * - suite
     - contents
     - builds
   * - unit-prim
     - FIFO against a queue with full and empty phases and a reset while
       holding entries, register file against an array with reads and writes
       on one address, synchronizer and reset synchronizer latency
     - none
   * - unit-tap
     - every TAP state and TMS arc against an independent state table,
       IDCODE, BYPASS, IR capture, REGACC reads and writes, too-early capture,
       dropped second command, odd access counts followed by Test-Logic-Reset,
       TRST or a core reset alone, both resets together, TRST with TCK
       stopped in Shift-DR, an access in the first TCK after each reset, core
       reset with a request in flight, and a random sweep that checks no
       access is invented or repeated. Run at a fixed and a random clock
       phase.
     - default
   * - unit-seq
     - every instruction class and op kind, nested loops to depth 4, hammer,
       pauses including a 2^32 - 1 count checked through the counter, every
       error code, per-group budget and LFSR, abort and restart with the same
       slot stream and cycle count, random hold with the stream checked after
       removing held cycles, element-boundary gaps, the ROM listing, March C-
       cycle count on 4,096 words
     - default, max
   * - unit-ctrl
     - register file arbitration and refusals, APB, scheduler groups against
       a separate greedy model with random selections and budgets, fabric
       latency and member alignment on 8 and 32 wrappers
     - default, lean, max
   * - unit-wrap
     - every address mode, order and direction including the idle slots
       after an instance's own last address, every background through the
       instance's scramble tables, byte masks, ECC bypass, every read latency,
       saturating fail counter, functional path in reset and test mode
     - 8 instances of default, 8 of max (including 64K x 144)
   * - test-model
     - the reference model and memory models alone: fault detection by each
       algorithm, address sequences visiting every in-range address once,
       the ROM words and the address-sequence table of the specification
     - none
   * - test-top
     - the top-level tests below
     - default
   * - test-top-model
     - the built-in set, each built-in alone and a loaded program over every
       address mode, order, direction, background, loop kind, hammer and a
       pause, on every instance with faults injected, groups formed by the
       toggle budget with an overweight instance, down passes over mixed
       shapes with faults at the last in-range word, byte masks; every
       FAIL_COUNT, INST_FAIL, STATUS and STEPS compared with the reference
       model
     - default
   * - test-lean, test-max, test-max-big, test-max-all
     - BUILD and reset values, registers of options left out, the APB tied
       off in lean, the built-in set on every lean instance, March C- on the
       64K x 144 instance of max with its cycle count (test-max-big), March
       C- on the other 31 max instances with groups formed by the budget
       (test-max-all), a core reset in mid-run followed by a clean run;
       results compared with the model
     - lean, max
   * - test-campaign-model
     - 5,000 single- and two-cell static faults on fixed seeds against the
       built-in set in the reference model, coverage and every miss printed
     - campaign configuration
   * - test-campaign
     - the same 5,000 faults in 157 RTL runs (one fault in each of 32 small
       instances per run) plus 8 microcode runs over every address mode,
       background, loop kind, hammer and a pause, each compared with the
       reference model instance by instance
     - campaign configuration

The campaign configuration (``dv/cfg/campaign/cmb_cfg_pkg.sv``) replaces the
build's instance table with 32 instances of 64 to 512 words, 13 of them with a
non-power-of-two row count, so that a run of the built-in set stays short.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - reg_access_tap, reg_access_apb
     - ID, BUILD, reset values, read-write registers, UCODE_HI stepping,
       refused writes that change nothing, partial PSTRB
   * - hammer_one_register
     - both masters on one register in the same cycles
   * - busy_refusals_apb, busy_refusals_tap
     - every run-changing write refused while busy
   * - error_codes
     - every error code, STEPS against the model
   * - abort_restart
     - TAP abort mid-element, restart with the same RUN_CYCLES and counts
   * - reset_in_pause
     - core reset during a retention pause, then a clean run
   * - core_reset_alone, tap_reset_alone, por_alone
     - each reset alone in mid-traffic and an access right after it
   * - no_repeat_across_reset
     - odd access counts then Test-Logic-Reset, TRST or a core reset
   * - test_mode
     - o_test_mode, ECC bypass and functional round trips
   * - targets
     - March C- cycle counts, alone and in a mixed group
   * - garbage_memory
     - a memory that returns garbage on every read
   * - last_word_down
     - a fault at the last word of the non-power-of-two instances in down
       passes of every mode
   * - drdf_back_to_back
     - a deceptive destructive read seen by March RAW only
   * - openocd
     - OpenOCD over remote_bitbang reads IDCODE and the ID register

Cover points
============

``make coverage`` checks that each of these was hit in its run
(``dv/coverage/cmb_cover.sv``):

* ``c_both_masters``: TAP and APB request in the same cycle
* ``c_busy_write_refused``: a run-changing write refused while busy
* ``c_bridge_met_reset``: a bridge request answered with met_reset
* ``c_bridge_cancel``: a bridge request ended by a reset
* ``c_reset_in_pause``: a core reset during a retention pause
* ``c_abort_busy``: an ABORT while a run is busy
* ``c_step_budget``: a run ended by the step budget
* ``c_log_overflow``: a fail counted in LOG_OVERFLOW
* ``c_vector_hold``: the vector FIFO asking for hold
* ``c_stopped``: a run stopped in stop mode
* ``c_resume``: a RESUME accepted
* ``c_abort_stopped``: an ABORT while stopped
* ``c_fuse_pulse_cut``: a program pulse ended by a reset

Suites of the option units
==========================

.. list-table::
   :header-rows: 1

   * - suite
     - contents
     - builds
   * - unit-ra
     - every spare configuration (rows 0 to 4 by columns 0 to 2) side by side
       on four shapes, 2,000 random fault maps each against the exhaustive
       check and the analysis model (repair target, no false repair, legal
       words covering every cell), review cases DR-5 and DR-6, faulty seeded
       row and column, garbage, a fault at the last word on a down count,
       pass start and reset in mid-search, the search time bound
     - unit
   * - test-diag-model
     - the fail-list model against hand-worked runs
     - none
   * - test-diag, test-diag-max
     - the hold protocol tests T1 to T9, DR-3, DR-4, abort while stopped and
       with records in flight, core, power-on and TAP reset while stopped,
       RESUME when not stopped, an access right after each reset, the March C-
       targets with fails, the slot alignment of members of different read
       latency
     - default, max
   * - test-diag-replay-a, test-diag-replay-b
     - 200 random fault maps, each run straight in count mode and again in
       stop mode with a random stop count, the log read out at every stop over
       TAP or APB; the concatenated records equal the model's fail list, the
       straight run logs the first 16 and counts the rest, the sum of
       FAIL_COUNT equals LOG_TOTAL plus LOG_OVERFLOW, and RUN_CYCLES less the
       stopped time equals the straight run's (50 more maps in test-diag-max)
     - default
   * - test-diag-garbage, test-diag-lean
     - garbage memories on three instances in stop mode with one record per
       stop and in count mode with saturation, one log record read by OpenOCD
       over remote_bitbang; the unmapped log registers of the lean build
     - default, lean
   * - test-repair-ra, test-repair-builtin
     - random fault maps on memories with spares; verdicts, repair words,
       INST_FAIL and FAIL_COUNT against the models, read over TAP and APB,
       RA_STATUS.valid after done without delaying it, START during a search
     - default
   * - test-repair-chain, test-repair-retest, test-repair-reset
     - CAPTURE, SHIFT, REPLACE and UPDATE with their refusals and cycle limits,
       core and TAP reset during a shift; retest runs with the applied repair
       equal to the analyzed one, a faulty spare found by the retest (SR-2),
       garbage memory; each reset alone with functional traffic on repaired
       rows (DR-8)
     - default
   * - test-fuse-image
     - the independent codec and CRC against the specification's example
     - none
   * - test-fuse-load
     - the fuse target on images of one to eight segments (one flip per word
       applied exactly, two to four flips in a word or spread over words
       flagged and not applied, counts printed), the header cases of DR-10 and
       SR-4, all-zero and all-one arrays, retries, READ, the power-on load with
       both resets (SR-1), IRQ_STATUS.fuse
     - default
   * - test-fuse-program, test-fuse-cut
     - wafer sort and final test programming with the merged repair applied at
       power-on, weak and stray bits, no room, nothing to do, the void rule;
       a power cut or core reset after every pulse of a PROGRAM, then load,
       RECOVER and a later PROGRAM (DR-9, SR-3)
     - default
   * - test-rom, test-rom-max
     - signatures against the test's own fold and MISR, a flipped bit, stuck
       bits and a decoder alias, four ROMs in one run, error 6, abort and
       resets in mid-sweep, functional reads around a run
     - default, max
   * - test-audit-capture
     - fail capture over several groups with stops across group changes and
       the reserved record bits, log reads racing the count, core reset with
       records in flight, MODE written while idle, error endings with fails
       pending, ABORT and RESUME back to back, analysis over groups and stops,
       and sparse fails without hold
     - default
   * - test-audit-repair
     - ABORT and core reset in the retest hand-over, segments after good,
       blank and corrupt loads, PROGRAM after a retest run, two flips at every
       word of an image, retest over several groups, analysis registers after
       a ROM run and with INST_SEL = 0, after error endings 1 to 5 and after
       ABORT at several points of a run
     - default
   * - test-option-no-repair, -no-diag, -no-rom, -no-apb
     - the default build with one option left out by parameter: March C- with
       faults against the model and every register and port of the absent
       option as the specification's option table says
     - default variants
