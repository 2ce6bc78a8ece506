============
Verification
============

We verify the block at two levels. The hardest units (TAP with its bridge,
sequencer, memory wrapper, redundancy analysis, repair chain, fuse
controller) and the small control units (register file, scheduler, fabric)
have testbenches of their own, run in Verilator with assertions on. The whole
block runs in a C++ Verilator harness with bus-functional models and
behavioral memories, against a transaction-level reference model. Expected
values come from the testbenches' own computations or from the reference
model, never from the design.

Every suite prints ``PASS name`` or ``FAIL name`` per case and ends with one
``N passed, N failed`` line, which CI reads together with the suite's exit
status (see CI). Seeds are fixed, and the harness starts every register from
random values (Verilator ``--x-initial unique`` with reset mode 2).

Harness
=======

``dv/tb/cmb_tb_top.sv`` instantiates ``cmb_top`` and exports DPI functions that
return the build's instance table, so one harness serves every build and the
campaign configuration. ``dv/tb/cmb_harness.cpp`` runs i_clk at 2,222 ps and
TCK at 20,000 ps on one picosecond time line, so the two clocks drift against
each other. It contains:

* a TAP model that follows the host timing rules of the specification (at
  least 8 TCK between an Update-DR that launches a request and the capture
  that reads it, polling with ``valid`` = 0 while ``pending`` is set)
* an APB4 master that waits for PREADY and reports PSLVERR
* a fuse macro model with word read and bit programming at the programmed
  sense and pulse widths, weak bits that need more than one pulse, bits that
  never program, stray set bits, power cuts after any pulse, a log of the
  words sensed, and counters for every violation of the port timing rules
  (sense and program together, address or bit changing during an operation,
  short pulses, no idle cycle between operations)
* a remote_bitbang server on 127.0.0.1 with bounded run time, used by the
  OpenOCD test
* one behavioral memory per SRAM port and a ROM model with full-width data
  and injectable faults (flipped bit, stuck data bit, decoder alias)
* a switch (``Harness::high_bits``, off by default) that drives random bits
  or all ones on the bits of ``i_mem_rdata`` and ``i_rom_rdata`` at or above
  each instance's and ROM's width in every cycle.

``Harness::reset_all`` waits for the power-on repair load to end, because
START is refused while it runs. Assertions can fire in the first two cycles
from random state, before the reset synchronizer output is known. Some suites
count assertion errors from the end of the first reset, but others, among
them the build and layout suites, count them from the start. An assertion
over state that is random before the first reset must therefore also require
the reset to have been high in the previous cycle.

Layout top
----------

The pnr build is also run through its layout top ``cmb_pnr_top``, which
carries the eight ASAP7 fakeram macros. ``dv/tb/pnr/cmb_tb_top.sv`` wraps it
under the harness's top name, so the same harness binds to it, and
``dv/tb/pnr`` holds behavioral models of the four macro shapes under the
macros' own module names. A model is a one-port memory with a read latency of
one cycle and no write mask, whose read data changes only on a read. It
samples its pins at the falling edge of the clock and acts at the rising edge,
because in a zero-delay gate-level run the cell flops that drive the pins
change in the same time step as the rising edge. The harness memories see no
traffic in this build.

A model takes one stuck-at cell from plusargs: ``+fakeram_stuck`` with a
fragment of its instance path (``g_mem[4]``, for example), ``+stuck_addr``,
``+stuck_bit`` and ``+stuck_value``. The fragment is the same in the RTL and in
the netlist, so one run works on both.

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
log registers in count and stop mode. Cycle counts are not predicted. They
are measured against the targets.

For a transparent run the model executes both passes of every group. The
prediction pass issues the compare reads only and checks program rules 7 to
9 before anything is written. The test pass issues the whole program with G
idle slots before each write that follows a read. Every instance keeps its
content register and one MISR per lane for each pass, with the byte mask
applied, and ECC instances are read with the bypass off. The model predicts
both signatures, ``INST_FAIL`` and ``FAIL_COUNT`` from the check, ``STEPS``
of both passes and the slots of each pass. An ABORT can be placed after any
number of issued slots. The model applies the held-ABORT rule to it and
reports where the ABORT took effect.

The memory model also sets and reads a word without an access. The tests use
this to load start content and to check that a transparent run restores it.

``dv/model/cmb_ra_model.cpp`` holds an exhaustive repairability check written
from first principles and a model of the specified analysis that predicts the
verdict and the repair word. ``dv/model/cmb_fuse_image.cpp`` is an
independent Hsiao (39,32) codec, CRC-32C and CRC-8, image builder and load
model, checked against the worked example and the check values of the
specification. The load model also lists the words that a load reads.
``dv/model/cmb_chain_model.cpp`` models the repair chain as the host sees it
between commands: the segments compressed to each instance's spares, the
window, ``CHAIN_INST``, the status flags and the applied words, with CAPTURE
by the verdict rule, the clear and update of a load and the retest
hand-over. It also holds the specification's bounds, against which the
tests check the measured busy times.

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
       on one address, synchronizer and reset synchronizer latency, OR tree
       and broadcast and vector fan-out trees against delay lines and after
       a reset
     - none
   * - unit-tap
     - every TAP state and TMS arc against an independent state table,
       IDCODE, BYPASS, IR capture, REGACC reads and writes, too-early capture,
       dropped second command, odd access counts followed by Test-Logic-Reset,
       TRST or a core reset alone, both resets together, TRST with TCK
       stopped in Shift-DR, an access in the first TCK after each reset, core
       reset with a request in flight, status polls while either reset pin is
       low, a command refused during a core reset, the shortest path from one
       Test-Logic-Reset edge to an IDCODE capture, and a random sweep that
       checks no access is invented or repeated. TRST low from power-up with
       TCK still through both core resets, a TRST pulse with TCK stopped in
       each of the 16 states, and 605 TRST falls swept across a register
       write, each performed access checked at the core side. Run at a fixed
       and a random clock phase.
     - default
   * - unit-seq
     - every instruction class and op kind, nested loops to depth 4, hammer,
       pauses including a 2^32 - 1 count checked through the counter, every
       error code, the PC with which every run ends (0 after a program counter
       range error, reserved built-in algorithms included), per-group budget
       and LFSR, abort and restart with the same slot stream and cycle
       count, ABORT in every cycle of a run with an empty selection and in
       the drain after an error, random hold with the stream checked after
       removing held cycles, element-boundary gaps, the ROM listing, March C-
       cycle count on 4,096 words
     - default, max
   * - unit-ctrl
     - register file arbitration with one access in flight, served R apart
       and alternating, refusals against the owners' busy state including a
       LOAD and a START from the two hosts, FAIL_COUNT reads and the clear at
       START, APB, scheduler groups against a separate greedy model with
       random selections and budgets, fabric latency, member alignment and
       the collector's hold on 8 and 32 wrappers
     - default, lean, max
   * - unit-wrap
     - every address mode, order and direction including the idle slots
       after an instance's own last address, every background through the
       instance's scramble tables, byte masks, ECC bypass, every read latency,
       saturating fail counter, functional path in reset and test mode, pops
       with and without send and the record at its fixed latency, count reads
       and clear, the registered hold level, and a wrapper failing on every
       read drained at one record per cycle without a hold. Transparent
       runs: the write data of every test pass write against a content
       register model, a pair of elements restoring every word for every
       pattern, transparent March C- with its signatures read word by word
       and against a signature folded from the start content, a bit changed
       between the passes, stuck-at cells inside and outside the byte mask,
       ECC left on, a garbage memory that reaches no compare and fails only
       the check, every word index, and the content-lost bit set, kept and
       cleared by each reset and the clear write
     - 8 instances of default, 8 of max (including 64K x 144), 1 of lean
   * - unit-diag
     - the collector with models of the pop fan-out, the wrapper FIFOs and
       the record and count trees at their fixed latencies: records in order
       and complete, no pop of an empty FIFO, one send per cycle, stop and
       resume, ABORT running and stopped, a core reset in mid-run, log reads
       while records are written, and a garbage memory that never holds
     - default, lean, max
   * - test-model
     - the reference model and memory models alone: fault detection by each
       algorithm, address sequences visiting every in-range address once,
       the ROM words and the address-sequence table of the specification,
       and transparent runs (content restored from random start content,
       signatures worked out by hand, detection, TR-4, TR-5, ECC, program
       rules, START refusals and held ABORT). Reserved built-in algorithms,
       plain and transparent, end with error 4 in the first of two groups
       without issuing a slot or executing an instruction.
     - none
   * - test-top
     - the top-level tests below
     - default
   * - test-top-model
     - the built-in set, each built-in alone and a loaded program over every
       address mode, order, direction, background, loop kind, hammer and a
       pause, on every instance with faults injected, groups formed by the
       toggle budget with an overweight instance, down passes over mixed
       shapes with faults at the last in-range word, byte masks. Every
       FAIL_COUNT, INST_FAIL, STATUS and STEPS is compared with the reference
       model.
     - default
   * - test-lean, test-max, test-max-big, test-max-all
     - BUILD and reset values, registers of options left out, the APB tied
       off in lean, the built-in set on every lean instance, March C- on the
       64K x 144 instance of max with its cycle count (test-max-big), March
       C- on the other 31 max instances with groups formed by the budget
       (test-max-all), a core reset in mid-run followed by a clean run.
       Results are compared with the model.
     - lean, max
   * - test-pnr
     - the layout top with the fakeram models: the instance table and BUILD,
       a functional write and read through every macro with the read data
       held across a write, March C- on all eight macros over APB with
       RUN_CYCLES within 10N + 64 of the 2,048-word macro, and the same run over
       the TAP with a stuck-at cell in instance 4 that fails in that instance
       only. Results are compared with the model.
     - pnr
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
   * - test-trans-campaign-model, test-trans-campaign
     - transparent March C- from seeded random contents on the same 5,000
       faults, against March C- in the reference model. Every fault that
       March C- detects and transparent March C- misses is printed with its
       class, and a miss outside the classes that the specification lists
       fails. The RTL runs compare ``INST_FAIL``, ``FAIL_COUNT``, both
       signatures of every lane, ``STEPS``, the cycle budget and the memory
       contents at the end with an access-by-access prediction.
     - campaign configuration
   * - test-trans-abort, test-trans-abort-groups
     - ABORT from APB and from the TAP at every element boundary, between the
       passes, between groups and at seeded random cycles of transparent
       March C- on instances 3 and 6 in one group and in two groups. Each
       aborted run must end with ``done`` and ``aborted``, the memory back at
       its start contents, ``INST_FAIL`` at 0, the accesses cut where the
       specification says and ``done`` within 2 x (2 + G) x L + 64 cycles.
       An APB ABORT swept cycle by cycle across the end of a test pass, with
       a stuck-at cell, must close the pass without a compare before its END
       and with one after it. TR-3 holds an ABORT over the pause of a loaded
       loop. The sweeps over two groups run in
       test-trans-abort-groups.
     - default
   * - test-trans-reset
     - core resets in the test pass (including its retention pause), in the
       prediction pass, after ``done`` and in a run that is not transparent,
       against the content-lost bits of every instance, kept through a
       second core reset and cleared by ``i_por_n`` and by writes of 1 from
       both hosts
     - default

The campaign configuration (``dv/cfg/campaign/cmb_cfg_pkg.sv``) replaces the
build's instance table with 32 instances of 64 to 512 words, 14 of them with a
non-power-of-two row count, so that a run of the built-in set stays short.
The two RTL campaign programs split their runs over ``--jobs`` workers (make
passes ``JOBS``). Run r goes to worker r mod jobs, and each worker has its own
harness and seed, so the results do not depend on when a worker starts. Under
``make -j`` a worker past the first starts only once it holds one of make's job
slots.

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
   * - rst_in_run_cycles, por_in_run_cycles
     - ``i_rst_n`` or ``i_por_n`` falling in mid-run, which stops the run at
       that edge and returns every register to its reset value. ``i_rst_n``
       keeps the applied repair and the fuse load fields, ``i_por_n`` clears
       them and starts a new load, and both keep the microcode store and the
       TAP
   * - rst_in_power_on_load
     - ``i_rst_n`` in mid-load, after which the load starts again at word 0
       in the first cycle out of reset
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
   * - release_* (12 cases)
     - an APB write or read set up in every cycle from five before the core
       leaves reset (fewer after a short pulse) to the cycle it leaves, for
       releases of ``i_rst_n`` and ``i_por_n`` alone, together, after
       two-cycle pulses, one or four cycles apart and with one pin falling
       just after the other rises. Each is answered R cycles after the later
       of the release and its access phase, with the pins traced and the
       first fuse strobe of a power-on load checked

Gate level
==========

``make gate`` and ``make xcheck`` run the synthesized netlist of
``cmb_pnr_top`` (``make synth-pnr``, or any netlist named by ``GATE_NETLIST``)
in Icarus, outside CI. They read the ASAP7 cell models of the flow (the
``*RVT*.v`` files and ``empty.v`` of ``platforms/asap7/verilog/stdcell``) and
the fakeram models, and they fail when the netlist or the cell models are
missing. Both run ``dv/gate/cmb_gate_tb.sv``, in which every net starts at X
and nothing has an initial value:

* All three resets are low from the start. In the first run both clocks
  run, and the core resets rise before ``i_trst_n``. In the second run
  (``+tck_still``) TCK stays still with ``i_trst_n`` low from power-up
  through the core resets and starts only after ``i_trst_n`` rises, as in a
  system with no debugger attached.
* The bench reads IDCODE, waits for the power-on load of a blank fuse array,
  reads ID over APB and over the TAP bridge, and runs March C- with the done
  interrupt enabled. It checks done, fail, ``o_irq``, STATUS, INST_FAIL, every
  FAIL_COUNT and RUN_CYCLES against 10N + 64 of the deepest selected macro.
* In the middle of every i_clk cycle it samples each control output
  (``o_tdo_en``, ``o_pready``, ``o_pslverr``, ``o_fuse_sense``,
  ``o_fuse_pgm``, ``o_irq``, ``o_repair_valid``, ``o_busy``, ``o_done``,
  ``o_fail``, ``o_test_mode`` and the ``ce_in`` and ``we_in`` pins of every
  macro) and prints the first cycle at which it is known. A core output must be
  known after the first rising edge of i_clk with the core resets low (cycle
  1), and ``o_tdo_en`` at once (cycle 0), because ``i_trst_n`` clears the TDO
  stage without a clock. An output that becomes unknown again fails.

``make xcheck`` runs March C- on instance 3 (64 words), once with each of the
two reset sequences, and ``make gate`` on all eight macros. ``make xcheck-rtl``
runs the same two cases on a Yosys elaboration of the RTL instead of the
netlist, so the start from X can be checked without synthesis.
``GATE_PLUSARGS`` adds a stuck-at cell as in the harness, with ``+expect_fail``
giving the instances that must fail.

``make gate-verilator`` runs the same bench with March C- on all eight macros
in Verilator, also outside CI. It reads the flow's combinational cells, but
the two flops of the netlist (DFFHQx4 and DFFASRHQNx1) come from
``dv/gate``, because Verilator schedules the flow's flop primitives wrongly
(see the known issues). Every net starts from a random value of
``GATEV_SEED`` (1 by default). Verilator has no X, so the checks of unknown
outputs pass trivially there and only Icarus covers the start from X. The
model is rebuilt only when an input, an option or the name of the netlist
changes.

On the current sources ``make xcheck`` and ``make gate`` pass on the netlist
of ``make synth-pnr``. Their checks and cycle counts are in the README
(Measured results). ``make gate`` took about 27 minutes beside four layouts.
``make xcheck-rtl``, the stuck-at runs and ``make gate-verilator`` were not
run on the current sources.

The C++ harness does not run the netlist.

Cover points
============

``make coverage`` merges the counts of the default model from test-top,
test-top-model, test-diag, test-diag-garbage, test-repair-chain,
test-repair-retest, test-repair-reset, test-fuse-load, test-fuse-load-word,
test-fuse-program, test-fuse-cut, test-fuse-cut-sweep, test-rom,
test-chain-serial, test-chain-fuse, test-chain-reset,
test-retest-abort, test-trans, test-trans-abort, test-trans-abort-groups and
test-trans-reset, and of the layout top from test-pnr. Line and branch counts
start when the first reset of a model ends, and a cover point counts only
after the first reset of its clock domain, because the flops start from
random values. ``c_fuse_pulse_cut`` is hit after that reset by
test-fuse-cut, which cuts a program pulse with a core reset
(``program_cut_in_pulse``).

The line, branch and cover point figures that ``make coverage`` measures on
the current sources are in the README (Measured results).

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
* ``c_chain_replace``: a REPLACE rotation of the chain completed
* ``c_chain_collect``: a SHIFT rotation loaded the window from the segment of
  CHAIN_INST
* ``c_chain_update_invalid``: an UPDATE refused only because the chain
  contents are not valid
* ``c_fuse_rotation_load``: a fuse image bit substituted into the chain during
  a load
* ``c_fuse_rotation_program``: a segment collected from the chain for
  programming
* ``c_fuse_pulse_cut``: a program pulse ended by a reset
* ``c_trans_rule_first_op``: a transparent run ended with error 7
* ``c_trans_rule_read_pol``: a transparent run ended with error 8
* ``c_trans_rule_state``: a transparent run ended with error 9
* ``c_trans_refused_rom``: a START refused with ``START_ERR`` 0xC
* ``c_trans_refused_stop``: a START refused with ``START_ERR`` 0xA
* ``c_trans_refused_retest``: a START refused with ``START_ERR`` 0xB
* ``c_trans_abort_held``: an ABORT held in a test pass
* ``c_trans_pause_cut``: a pause ended early by a held ABORT
* ``c_trans_check_slot``: the check slot issued at the end of a test pass
* ``c_trans_close_slot``: the close slot issued at the end of an aborted
  test pass
* ``c_trans_lost_by_reset``: a content-lost bit set by a core reset
* ``c_trans_lost_por_clear``: a set content-lost bit cleared by ``i_por_n``
* ``c_trans_lost_host_clear``: a set content-lost bit cleared by a write of 1
  to ``TSTATE``
* ``c_trans_check_1_lane``: a check of stepped signatures on an instance of
  one lane
* ``c_trans_check_2_lanes``: the same on an instance of two lanes
* ``c_trans_check_5_lanes``: the same on an instance of five lanes
* ``c_trans_check_differs``: a check that found the signatures different

The default build has instances 8 to 32 bits wide (one lane), 40 and 64 bits
wide (two lanes) and 144 bits wide (five lanes). Three and four lanes need
widths of 65 to 128 bits, which this build does not have, so they have no
cover point. The max build has all five lane counts, but its model carries
no coverage counters.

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
   * - unit-chain
     - chain controller, fan-out tree and segments against the bench's own
       copy of every segment: CAPTURE with and without analysis, UPDATE,
       SHIFT and REPLACE of every instance and of the numbers past the last,
       fuse load rotations ended by an update, a rotation without records, a
       load of every instance in one rotation, PROGRAM rotations that collect
       the captured words, random command sequences, a core reset in
       mid-rotation that keeps the applied repair. The busy time of every
       command and the waits of fuse rotations are checked against their
       bounds and printed with the ``o_mem_repair`` delay of UPDATE.
     - default, max, pnr
   * - unit-fuse
     - fuse controller with its macro port, with images and expected results
       from the image model and a behavioral chain controller that checks
       every step against the order rules of the interface: the example
       segment of the specification, loads of one segment and of every
       instance in one segment, the last record winning, records out of order
       or repeated, order across segments, a check failing inside a streamed
       segment (uncorrectable record word, CRC, instance past the build,
       missing spare) with its rotation still completed, blank, partial commit
       and interrupted segments not streamed, a cut segment that holds the
       commit constant in record word 1 or, with one flipped bit, in its CRC
       word, the power-on load with a core reset in a paused rotation, 60
       random images. PROGRAM on a blank array, append then load, a voided
       append position, every instance, a verify failure in a record, no
       capture before the checks. Every load checks the interrupted and void
       flags and that no body word of an interrupted segment is sensed, and
       every attempt ends within the load bound.
     - default, max, pnr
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
       TAP or APB. The concatenated records must equal the model's fail
       list, the straight run must log the first 16 and count the rest, the
       sum of FAIL_COUNT must equal LOG_TOTAL plus LOG_OVERFLOW, and
       RUN_CYCLES less the stopped time and a tail at the end must equal the
       straight run's. The ``replay_max`` case of test-diag-max runs 50 more
       maps.

       The tail must lie within two bounds. The upper bound is the number of
       records after the last stop that the straight run counted, plus
       ``FABRIC_LAT``, or 0 when it counted none. It assumes that the stopped
       run is not behind the straight one at its last stop, while the
       specification only limits the tail to ``LOG_OVERFLOW`` +
       ``FABRIC_LAT``. The lower bound comes from the drain, because done
       rises no earlier than ``FABRIC_LAT`` + 13 cycles after the last slot
       in either run. It can be below 0, because after the last RESUME the
       stopped run decides the fails of the slots that were in flight back
       to back, while the straight run waits for each of them to arrive.
     - default
   * - test-diag-garbage, test-diag-lean
     - garbage memories on three instances in stop mode with one record per
       stop and in count mode with saturation, one log record read by OpenOCD
       over remote_bitbang, and the unmapped log registers of the lean build
     - default, lean
   * - test-repair-ra, test-repair-ra-b, test-repair-builtin
     - random fault maps on memories with spares, with verdicts, INST_FAIL
       and FAIL_COUNT against the models, the repair words read through CAPTURE
       and one SHIFT per instance and then applied by UPDATE, over TAP and
       APB, CAPTURE during the search, reads of unmapped words between 0x077
       and 0x0F6 refused, RA_STATUS.valid after done without delaying it,
       START during a search
     - default
   * - test-repair-chain, test-repair-retest, test-repair-reset
     - CAPTURE with and without valid analysis, SHIFT, REPLACE and UPDATE with
       their refusals and busy bounds, UPDATE refused until the content is
       valid, ``CHAIN_INST`` past the instances, chain commands refused during
       a run and during the power-on load, core and TAP reset during a SHIFT
       (test-repair-chain). Retest runs with the applied repair equal to the
       analyzed one, a faulty spare found by the retest (SR-2), garbage
       memory, a fault at the last word on a down count (test-repair-retest).
       Each reset alone with functional traffic on repaired rows (DR-8), and
       an access in the first cycle after ``i_rst_n`` (test-repair-reset).
     - default
   * - test-chain-serial, test-chain-serial-max
     - the serial chain at the top against the chain model: segment lengths
       and ``CHAIN_LEN`` of the build, random words REPLACEd, read back by
       SHIFT and applied by UPDATE over APB and TAP, with ``o_mem_repair`` of
       every instance changing in one cycle, SHIFTs in random order, fields of
       absent spares, ``CHAIN_INST`` past the instances (default) and the
       instances without spares (max), ``CHAIN_STATUS.valid`` after resets,
       loads, PROGRAM and retest runs with UPDATE refused while it is 0,
       REPLACE after a core reset and CAPTURE (CR-2), CAPTURE after runs over
       every instance, a subset and none (error 6), CAPTURE without valid
       analysis during the search and after an ABORT, CAPTURE after a retest
       run, busy of every command against its bound and refusals while a
       rotation runs. On max the cases read and write only the first and
       last instances and those without spares, because its rotations are
       long.
     - default, max
   * - test-chain-fuse
     - fuse images through the chain: the last record winning over segments
       with a void word and an interrupted segment between them, the first
       and last instance in each of eight segments, every instance in two
       segments, bits 31:30 of record word 3, records out of order or
       repeated (CR-1), which leave the chain cleared and UPDATE refused,
       also at power-on. A repair-and-retest run, PROGRAM and a power-on load
       (CR-3), ``CHAIN_STATUS.busy`` low while a load or PROGRAM uses the
       chain, and PROGRAM of instances spread over the chain, first and last
       included, read back by a load (CR-1).
     - default
   * - test-chain-reset, test-chain-reset-max
     - * a core reset in mid-rotation of SHIFT and REPLACE at every cycle
         near the start and the end of the rotation, then CAPTURE and an
         UPDATE that changes nothing
       * an UPDATE over the TAP whose Update-DR falls in the first TCK cycles
         after a core reset, and a TAP reset alone in mid-rotation
       * a core reset at points of a LOAD, which is not restarted and keeps
         the applied repair and the last result
       * a core reset or ``i_por_n`` at points of the power-on load (CR-4),
         which restarts, with START and chain commands refused until it ends
       * a core reset at points of a PROGRAM, and a TAP reset during the
         rotations of a load and of PROGRAM
       * a core reset swept over the retest hand-over, after which every
         instance keeps its old repair or every one has the captured one
       * an access in the first cycle after each of these core resets

       The max suite runs the rotation and power-on cases at a few points of
       its long chain.
     - default, max
   * - test-retest-abort
     - a repair-and-retest run on two instances with stuck cells, first
       without ABORT and with one register read per run, so that
       ``RA_STATUS``, ``CHAIN_STATUS``, ``INST_FAIL`` and ``LOG_COUNT`` are
       read in every cycle from before v to past c + 8 and checked against the
       hand-over cycles of the specification, with ``o_mem_repair`` changing
       in c + 5. ABORT is then accepted in every cycle from four cycles before
       the end of the test pass to four cycles after the first access of the
       retest pass. Each outcome is checked against its row of the ABORT
       table, with the chain status after busy falls, the segments and the
       applied repair with the cycle of its change, and ``RA_STATUS``, the
       verdicts, ``INST_FAIL``, ``FAIL_COUNT``, the log records, STATUS,
       ``IRQ_STATUS`` and ``RUN_CYCLES`` exactly. The cycles from the ABORT to
       done are printed as open. A one-group run without retest is then
       aborted in every cycle from 16 cycles before done to one after, and
       each run is checked against the seal rule: unsealed before the drain's
       last cycle, sealed and aborted from it, no effect in the done cycle. ABORT in every cycle of a run with
       ``INST_SEL`` = 0, with STATUS read in every cycle after it, and a
       retest run with ``INST_SEL`` = 0.
     - default
   * - test-fuse-image
     - the independent codec against the specification's example words, the
       CRC-32C and CRC-8 check values (0xE3069283 and 0xF4), and the load
       model's rules. Valid headers must lie at least six bits apart, and no
       pattern of one to four flipped bits in a valid header (L = 7 to 255,
       5,806,710 patterns) may decode to another valid header. A cut segment
       is skipped unread whatever its body holds, also when record word 1 is
       the commit constant and the CRC word lacks one bit.
     - none
   * - test-fuse-load, test-fuse-load-word
     - the fuse target on images of one to eight segments (one flip per word
       applied exactly, two to four flips in a word or spread over words
       flagged and not applied, counts printed), the header cases of DR-10 and
       SR-4, all-zero and all-one arrays, retries, READ, the power-on load with
       both resets (SR-1), IRQ_STATUS.fuse, and the busy time of every LOAD
       against the specification's bound with ``CHAIN_STATUS`` after it.
       Nine images with a cut segment whose body holds the commit constant as
       its CRC word or in every word, the constant with one flip,
       uncorrectable, void or blank words or valid headers, with the cut
       segment first, between two good segments and ahead of a void word.
       None of its body may be sensed, and the good segments must apply with
       the interrupted flag set. The power-on load of such an image follows,
       then a PROGRAM that appends after the cut segment (``cut_segment_body``).
       The two to four flips in one word run in test-fuse-load-word.

       In these suites and in test-fuse-program, test-fuse-cut and
       test-fuse-cut-sweep, every LOAD and power-on load of a
       blank or good image must sense exactly the words that the model reads.
     - default
   * - test-fuse-program, test-fuse-cut, test-fuse-cut-sweep
     - wafer sort and final test programming with the merged repair applied at
       power-on, the analysis words read through CAPTURE and SHIFT, the chain
       left captured and unapplied by PROGRAM and untouched when it has
       nothing to do, weak and stray bits, no room, the void rule
       (test-fuse-program). A power cut or core reset after every pulse of a
       PROGRAM, then load, RECOVER and a later PROGRAM (test-fuse-cut-sweep,
       DR-9, SR-3).

       Spare rows of instance 0 written by REPLACE and a stuck cell that
       takes a spare column give a record whose word 1 is 0xF3CF3CF3. A
       PROGRAM of that record with a CRC bit that never programs must end
       with "verify failed", on a blank array and after a good segment. LOAD
       and the power-on load skip the segment as interrupted and keep the
       earlier segment applied, RECOVER has nothing to do, and a later PROGRAM
       appends after the cut (test-fuse-program). The same PROGRAM is cut by
       a core reset at five points and by a power cut at two once record
       word 1 has been written, and each cut is followed by a load and
       RECOVER, and for the first core reset and both power cuts by a later
       PROGRAM (test-fuse-cut).

       Two such failures in a row must leave both cut segments skipped, with
       the second PROGRAM placed after the first and the next one after the
       second (``failed_append_twice``). A stuck data bit in record word 1
       leaves a word that still corrects to the commit constant. The segment
       must again be skipped, RECOVER writes nothing, and a LOAD after RECOVER
       gives the same result (``failed_commit_record_word``). A failed append
       into words 249 to 255 must leave the image end at 256, so the next
       PROGRAM ends with "no room" and writes nothing
       (``failed_append_last_words``). After a failed append, a later PROGRAM
       is cut by a core reset in its header or in its commit word. RECOVER
       must void that header or complete that commit word behind the cut
       segment, and the loads after it keep the earlier segment applied
       (``recover_after_failed_append``, test-fuse-cut).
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
       pending, ABORT and RESUME back to back, analysis over groups and stops
       with the words read through CAPTURE and SHIFT, and sparse fails without
       hold
     - default
   * - test-audit-repair
     - ABORT and core reset in the retest hand-over, segments after good,
       blank and corrupt loads with UPDATE refused after a corrupt one,
       PROGRAM after a retest run, two flips at every word of an image, retest
       over several groups, analysis registers and the words that CAPTURE
       takes after a ROM run and with INST_SEL = 0, after error endings 1 to 5
       and after ABORT at several points of a run
     - default
   * - test-audit-spec
     - ``o_test_mode`` against ``o_busy`` and ``o_done`` with random functional
       traffic on every port. While test mode is low the port must be exactly
       functional, while it is high functional writes must not land, and test
       accesses stay in range with no bits above the width. ECC bypass,
       ``o_fn_rdata`` and RUN_CYCLES are checked against the pins. The suite
       also covers results cleared by an accepted START and kept by a refused
       one, the microcode store kept across ``i_rst_n`` and ``i_por_n``, START
       in the transfer after an INST_SEL or TOGGLE_BUDGET write, an IRQ_STATUS
       clear swept across the done and fuse events, the IRQ_STATUS bits of
       every run ending against every IRQ_EN, FUSE_SENSE 0 acting as 1, a
       FUSE_SENSE write in mid-strobe, error precedence, the groups left after
       an error, reserved microcode fields, reserved register bits, commands
       with more than one bit, and the default build's instance table,
       scramble maps and ``CHAIN_LEN`` against the specification's table
     - default
   * - test-audit-ops
     - writes with every partial PSTRB to the command and read-write
       registers, refused with nothing started or written, reads with PSTRB 0,
       PPROT and PADDR bits 1:0 ignored (a START at byte address 0x00B). Host
       writes of ``CHAIN_INST`` and each window word aimed across a REPLACE
       rotation, and writes and commands right behind CAPTURE and UPDATE, with
       every segment checked against the chain model. ``CHAIN_INST`` and the
       window kept by LOAD, a retest run and PROGRAM. Every register after
       power-up, ``i_rst_n`` and ``i_por_n`` with all writable registers
       changed and all result registers set, and the ports under functional
       traffic while each reset is low. ``o_test_mode`` over two groups, stops,
       a retest run, an error and an ABORT, with functional writes driven into
       every port in test mode, and the least gap from a group's last access to
       the next group's first access and to done. All 1,024 word addresses read, writes to every
       hole. The fail log of a retest run in count and stop mode, with
       ``LOG_TOTAL`` counting the retest pass's records released by RESUME.
       An element of eight operations and nested loops logged against the
       model, with the tag iteration wrapping past 255. Budget 0 and an
       unselected overweight instance. Load attempts saturating at 15. TMS
       patterns on a running TCK while ``i_trst_n`` is low, which the TAP must
       ignore.

       Command writes with reserved bits over both hosts. START, ABORT and
       RESUME (at two stops) with bits above 2 set act as the command, and an
       ABORT with such bits while idle does nothing. The four chain commands
       and LOAD, READ and RECOVER with bits above 3 set act as well, checked
       against the chain and fuse models. Writes with two or more of the
       command bits set are refused idle, busy and stopped, and a status read
       right behind each shows that nothing started. Functional traffic with address bits above each
       instance's ``aw`` and data and mask bits above its width, with no run
       and beside a March C- on two instances: ``o_mem_addr``,
       ``o_mem_wdata`` and ``o_mem_wmask`` of every instance out of test mode
       equal the inputs within the widths in every cycle, and ``o_fn_rdata``
       equals ``i_mem_rdata`` with random bits above the width. ``o_irq``
       with i_clk held high while every data, APB, TAP, functional, memory,
       ROM and fuse input changes, TCK toggles with ``i_trst_n`` low and the
       core resets fall and rise, evaluated without an edge: low and high,
       with ``IRQ_EN`` clear, set and partly set, idle, running and stopped.
     - default
   * - test-meet
     - the pairs of the specification's table of requests that meet, with
       each request aimed at one cycle and one run per cycle. A TAP START or
       RESUME meets an APB write or log read in every cycle around it, with
       the APB or the TAP served last and as the first accesses after
       ``i_rst_n``. ``i_rst_n`` and ``i_por_n`` fall in every cycle of an APB
       transfer and end over its setup phase. A core reset falls or ends in
       every cycle around a REGACC Update-DR, and TRST comes in every cycle of
       a handshake, alone, with the core reset and between two TCK edges.
       Captures follow 0 to 10 TCK in Run-Test/Idle. START, ABORT, a MODE
       write and an IRQ_STATUS clear are swept around the end of a run, ABORT
       around the end of a run against the seal rule, ABORT
       over the first cycles of a run and over an error and its drain, and
       START over the 3 to 14 cycles after an INST_SEL or TOGGLE_BUDGET write.
       Log reads are swept around a push, window reads and chain, run and
       fuse requests around a SHIFT, and requests around the end of a fuse
       READ. CAPTURE, PROGRAM and verdict reads are swept around the rise of
       ``RA_STATUS.valid``, START and fuse commands after an ABORT in the
       retest hand-over, and the writes that a busy run lets through or
       refuses are checked once. A status read aimed at the same cycle tells
       whether each request met the busy state.
     - default
   * - test-pc-width
     - the live ``PC`` read over APB and over the TAP in every pause of a
       program that nests repeat and background loops to depth 4 and runs
       the outer loop twice, in the second of two groups after the first
       ended at END with frames on the stack, in the first pauses after an
       ABORT, after each error stop (codes 2 to 5) and after a core reset at
       depth 4, and in every element of the built-in set, of March C- and of
       checkerboard. Each read must fall inside its pause, bounded by
       RUN_CYCLES less the pause slots, or inside its element, taken from the
       accesses on the memory port. After a run ``PC`` must hold the entry and
       depth with which it ended: the END entry (depth 2 where END leaves two
       frames, and the last END of the built-in set, March C- and
       checkerboard), the pause in which an ABORT from either host landed,
       the entry at which each error stopped the run with its depth, and
       entry 0 after error 4. It reads 0 after a core reset, and 0 again a
       few cycles after the next START, before the live values of that run.

       A program counter range error must leave ``PC`` at entry 0 with the
       stack depth of the failed fetch. The cases are the reserved built-in
       algorithms 5 to 7 with ``INST_SEL`` = 0x40, also transparent and over
       two groups, and microcode runs that fetch entry 64 at depths 0, 1 and
       4, with loops closing at entry 63, over two groups and in a
       transparent prediction pass. Each runs once after a run that leaves
       ``PC`` at another entry and depth and once right after its own error.
       STATUS, STEPS against the model, ``INST_FAIL``, every ``FAIL_COUNT``,
       ``GROUP`` and ``IRQ_STATUS`` are checked. A reserved algorithm and
       every later group must make no memory access, and a prediction pass
       no write (``pc_range``).

       March C- on every instance with random bits and with all ones on
       ``i_mem_rdata`` above each instance's width, first clean and then with
       a stuck-at cell on the top bit inside the width of each instance:
       FAIL_COUNT, the log, RA_STATUS, the verdicts and the repair words equal
       the model and the run without noise, with the same RUN_CYCLES. The ROM
       signature with the same noise on ``i_rom_rdata`` equals the model's.
       ``o_mem_wdata`` and ``o_mem_wmask`` above the width are checked on
       every test write.
     - default
   * - test-fuse-timing
     - ``FUSE_PULSE`` written over APB and over the TAP while a pulse of
       PROGRAM runs, and ``FUSE_SENSE`` written over APB and over the TAP while
       a strobe of LOAD runs and over APB in the read-back of a word in
       PROGRAM. The operation in flight must keep the old length and every
       later one must have the new length, and the write must be accepted and
       read back at once. The length of every strobe and pulse is derived
       from the cycle in which ``o_pready`` is high for an APB write, and
       from a window bounded by APB reads of the register for a TAP write,
       which no operation may start inside. APB writes of ``FUSE_PULSE`` are
       also swept over the cycles around a pulse of PROGRAM, and of
       ``FUSE_SENSE`` over the cycles around a strobe of LOAD. Each sweep
       must see the write at least once from the cycle before the operation
       rises, the cycle it rises, its last cycle, every gap cycle and the
       rise of the next one.

       Every strobe and pulse is recorded at the pins with the port rules
       checked in every cycle, and the image, ``FUSE_STATUS``,
       ``FUSE_IMAGE`` and the repair of a LOAD afterwards are checked
       against the image model.
     - default
   * - test-access
     - APB transfers with the wait state counted in every cycle, alone,
       back to back and against the TAP, and every refusal of the
       specification, with ``o_prdata`` checked to be 0 in every ``o_pready``
       cycle that does not end a good read and every APB output 0 in core
       reset and the two cycles after. Transfers set up around the end of each
       reset and open when ``i_rst_n`` or ``i_por_n`` falls. The REGACC
       ``core_reset`` bit while either reset pin is low and after both rise, a
       command issued in reset, and TRST or five TMS ones during a pending
       command. Sixteen patterns of ``i_rst_n`` and ``i_por_n`` pulses,
       alone, together and overlapping, each followed by a read of 62
       registers against their reset values.
     - default
   * - test-harden
     - March C- on the 4,096-word instance returning garbage on every read in
       count mode within 10N + 64, FAIL_COUNT read by both hosts while one
       instance is popped every cycle, a TAP LOAD, START or UPDATE against an
       APB START, LOAD or CAPTURE swept over their offsets, an ABORT served
       right after a START from the other host with every result register
       read 0, a core reset with TCK still and TRST low from power-up, and a
       TRST pulse with TCK stopped followed by TMS 0, 1, 0, 0 into Shift-DR

       Run control around group ends and done, one run per cycle of each
       request. APB requests are aimed by their PREADY cycle, and a TAP
       command waits in Pause-DR while TCK is held and is released at a
       distance that was measured with a START. A run of three groups ({2},
       {3} and {6} at a budget of 3, one stuck cell per instance, that of
       instance 3 read by the last slot of its group) takes an APB and a TAP
       ABORT in every cycle from the last slot of group {3} to two cycles
       after the first slot of group {6}, and an APB ABORT in every cycle
       from the last slot of group {6} to two cycles after done. Each run
       must issue exactly the slots up to the one that leaves the sequencer
       in the cycle in which the ABORT is accepted, end aborted no later
       than a plain run with ``RA_STATUS.valid`` at 0, keep the verdicts of
       groups that ended, and show no compare of a later group. A group must
       read its verdict exactly when the ABORT was accepted in or after the
       cycle e in which its drain ends, and "not run" otherwise. Done of the
       plain run gives e of group {6} (done at e + 2), and group {3} drains
       as long as group {6}, because both end with one failing read in their
       last slot and nothing held.
       ``GROUP`` must not show the next group before the earliest group
       change. A START from the other host, both ways round, is aimed at
       every cycle from five before done to five after, and must be refused
       before the done cycle and accepted from it, with ``RUN_CYCLES`` of
       both runs equal to a plain run's. A ROM run is checked at its pins,
       ``ROM_STATUS``, ``ROM_SIG`` and ``STATUS`` are read in every cycle
       around done, and an ABORT is swept from 14 cycles before the last
       read to two cycles after done. Runs with ``INST_SEL`` = 0 end with
       error 6, ``aborted`` 0 and ``RA_STATUS.valid`` 1 under an ABORT in
       every cycle it can reach, also with ``MODE.retest``, and a ROM run
       with ``ROM_SEL`` = 0 leaves the ROM registers as they were.

       Each of the three ABORT sweeps must reach at least one cycle in which
       a slot leaves the sequencer as the ABORT is accepted, so the issue of
       that slot is checked in all of them.
     - default
   * - test-option-no-repair, -no-diag, -no-rom, -no-apb, -no-transparent
     - the default build with one option left out by parameter: March C- with
       faults against the model and every register and port of the absent
       option as the specification's option table says
     - default variants
   * - test-trans
     - Transparent runs from random start content, each against the
       specification's signature rule and the reference model. Transparent
       March C- on three instances of read latencies 1 to 3 split into two
       groups by ``TOGGLE_BUDGET``, and a loaded program with every background
       pattern, a background loop, a repeat with a pause while the words are
       inverted, and idle and ignored operations. Every word must be back at
       its start value, both signatures of every lane equal to the expected
       ones, and ``INST_FAIL``, ``STATUS.fail``, ``RA_STATUS.valid`` and
       ``LOG_COUNT`` at 0. Transparent March C- on the 4,096-word instance
       within (5 + 9 + 4G) x N + 128 cycles, and with three smaller instances
       in its group within its own time plus 128.

       Every program rule error, the built-in algorithms 0 to 3 and the
       reserved ones, and the precedence of the step budget and of a stack
       underflow, each with no write at any memory port and the content
       unchanged. TR-1, TR-2 at budgets 7 and 5, TR-4 (address 5 of a 64-bit
       instance reaching word 6), TR-5 (byte 0 out of ``BYTE_MASK``), a
       stuck-at cell in the top lane of the 144-bit instance, where only
       that lane's signatures may differ, and an ECC instance with correctable errors at the start, which must hold the
       corrected words afterwards. Every refused START over APB and the TAP
       with its ``START_ERR`` and nothing else changed, and a START while
       busy. Reads of ``START_ERR``, the signatures and ``TSTATE`` right after
       ``i_rst_n``, ``i_por_n`` and TRST, each alone in the prediction pass,
       the test pass or after a run, and the write-1-to-clear of ``TSTATE``
       while busy.
     - default
   * - test-trans-max, -pnr, -option-no-repair, -option-no-diag,
       -option-no-rom, -option-no-apb
     - the fault-free runs of test-trans on the build's smallest instances,
       and the refused STARTs as the build's options allow them
     - max, pnr, default variants
   * - test-trans-lean, -option-no-transparent
     - ``MODE.transparent`` reads 0, the words from 0x200 to 0x3FF are
       unmapped on both hosts, ``START_ERR`` stays 0, and a START with the
       transparent bit runs algorithm 4 as a plain run
     - lean, default variant

Mutants
=======

``dv/mutants/mutants.tsv`` holds the planted faults, one row each with its
file, line, class, old and new text and the make target that kills it.
``scripts/mutants.py draw`` takes the lines with ``shuf`` from the given files,
half from control files where there are any, and changes each line with the
first operator of a fixed list that applies. ``make mutants`` applies every
active row to a copy of the tree and runs its target there. CI below says
which ends of a run kill a mutant.

Rows are only added. A row is retired, with the reason in its ``active``
column, when it does not build or its line is gone, and a redraw on the same
files takes its place. When edits above a row move its line, the row gets the
new line number.

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
   * - killed by their target
     - 62
   * - proved equivalent by eqy in ``dv/mutants/equivalence``
     - 4 (M03, M18, M23, M39)
   * - waived in ``dv/mutants/waivers.txt``, with a qualified proof
     - 1 (M11)
   * - retired
     - 16 (M05, M17, M34 to M36, M40, M45, M46, M52, M55 to M57, M75 to M77,
       M80)

Notes on the rows:

* The draw cannot be limited to the lines that a change added, so the rows
  for transparent runs (M62 to M74) were drawn over the whole files of the
  sequencer, the wrapper and the register file. Five of them (M62, M63, M67,
  M69, M73) sit on transparent logic.
* M73 changes the ROM refusal of START, which only a build without the ROM
  option can see, so its target runs the register file bench of the lean
  build.
* M64 sets the sequencer's run start out of reset. The only reader at the top
  gates it with the ROM run flag, so unit-seq checks that the run start
  follows a START only, also after a reset.
* M67 is killed by the assertion ``a_write_after_its_read`` of
  ``cmb_wrap_trans``. M78, M79, M81 and M82 are killed in unit-prim, by the
  trees' own latency assertions ahead of the bench's delay-line checks.

Equivalence proofs
------------------

A row with proof files in ``dv/mutants/equivalence`` is proved equivalent
with eqy instead of being run. ``scripts/mutants.py run`` runs ``eqy -j 2`` on
each file with a 1,800 s limit, and the row passes only when every file ends
in PASS. A proof that does not decide counts as not run. In eqy the gold
registers start unknown and the mutant's start at any value, and a gold bit
is compared only once it is known. Reset is a free input, so a proof covers
every run from the first cycle with reset asserted, with later resets at any
time.

No proof uses eqy's ``sat`` strategy. It starts every register undefined and
also requires the mutant's registers to start defined, so its base case has no
model and it passes a partition whose reset values differ, which sby reports
as a failure. The proofs of M03, M11 and M39 close their partitions by
k-induction in sby at depth 5 and leave the rest to PDR. Run one row at a time
with ``scripts/mutants.py run --only``, they passed in 241 s (M03), 59 s (M11)
and 282 s (M39).

M18 and M23 set the clear flag of the wrapper's stimulus and decode stages
out of reset. The extra clear leaves when reset ends, runs through the compare
pipe to the fail counter and through the transparent read pipe to the lane
signatures, and finds both still at their reset values. The proofs match only
registers and ports, and the clear path is left unmatched together with the
compare, check and signature-step flags beside it. The fail counter, the
signatures and the fail flag are bound into the partition of the word return,
so each of them is compared in every cycle. Every partition then closes by
k-induction in sby at depth 10, and none is left to PDR. The longest clear
path (M23 at read latency 3) needs depth 8.

Both mutants are proved on instances 0, 2 and 6 of the default build. The
table gives the wall times with two jobs, while other work loaded the eight
cores (load average 5 to 16).

.. list-table::
   :header-rows: 1

   * - proof
     - partitions
     - three runs (s)
     - beside two other proofs (s)
   * - ``M18_inst0``
     - 69
     - 142, 84, 85
     - not run
   * - ``M18_inst2``
     - 85
     - 104, 83, 66
     - not run
   * - ``M18_inst6``
     - 77
     - 1,190, 113, 110
     - 205
   * - ``M23_inst0``
     - 69
     - 152, 98, 97
     - not run
   * - ``M23_inst2``
     - 85
     - 105, 92, 93
     - 181
   * - ``M23_inst6``
     - 77
     - 92, 107, 105
     - 205

In the 1,190 s run two sby runs side by side sat idle for 18 minutes, one of
them after its proof had ended, waiting on the named-pipe jobserver of eqy's
make. ``scripts/mutants.py`` therefore runs eqy with
``MAKEFLAGS=--jobserver-style=pipe``. The jobserver then does not reach sby,
which runs its engines one after the other. The runs beside two other proofs
were made that way, ``M18_inst6`` alone took 101 s, and
``scripts/mutants.py run --only M18 M23 --jobs 1`` passed both rows in 283 s
(M18) and 290 s (M23).

Formal proofs
=============

``make formal`` proves small wrappers in ``formal/`` with SymbiYosys and then
runs the same wrappers in a random Verilator bench (``formal/cmb_fv_bench.sv``).
A wrapper takes all its free inputs from one stimulus word, instantiates the
RTL unit and adds the ghost state its properties need. Yosys reads only
immediate assertions and clocked properties of one expression, so each
property is written in that form for the proof and again as concurrent SVA,
and the bench checks both. The bench drives random bits for 200,000 cycles and
fails unless each of the wrapper's activity flags (four, five in the
collector and fabric_tree wrappers, six in the chain wrapper and seven in the
seq wrapper) was seen at least 8 times.

Every proof is unbounded except the replay task of the seq proof, which is
bounded at 20 cycles. We use PDR (``abc pdr``) where it finds the invariants
itself, and k-induction (``smtbmc``) where the wrapper states them as
assertions of their own. A proof passes only when sby reports PASS. A
counterexample, an induction that does not close, an error and the 900 s
time-out all fail the target. With two jobs the whole target takes a few
minutes on an idle machine. Beside a loaded test stage the bridge proof can
take more than 240 s, and the time-out leaves room for that. The seq proof
uses k-induction, because PDR took about 13 minutes on one core for it and its
anytime schedule over many properties follows wall time. With two jobs pinned
to two cores of a loaded machine the twelve proofs took 230 s, and the seq
proof was the longest at 109 s, most of it in the depth-20 BMC of its replay
task.

.. list-table::
   :header-rows: 1

   * - proof
     - unit and size
     - properties
     - engine, time
   * - seq, prove task
     - sequencer with fetch, loop stack, element engine and ROM of the
       default build, normal and transparent runs of every program source
       and of algorithms 0 to 4. Each read of the microcode store returns
       any word (``formal/cmb_ram_sp_any.sv``). Budgets 0 to 7, group
       lengths 0 to 3, loop counts up to 3, pauses up to 4 cycles, hammer
       and walk index up to 1, ROM length up to 3
     - * a group or test pass executes at most ``STEP_BUDGET``
         instructions, and the next one is refused with error 5
       * an illegal word is never executed and ends the run with error 1
         unless the budget or the program counter range comes first
       * after an error no slot is issued and no instruction taken, and
         ``done`` reports the code within DRAIN + 1 cycles that are neither
         held nor waiting for fail capture
       * at most two cycles without issue between two instructions
       * a run with an empty selection ends with error 6 and ``aborted`` = 0,
         whatever ABORT does
       * ``STEPS`` stays at all ones until the next START
       * the busy flag follows the state, and no done pulse comes while busy
       * a group and a test pass start with the fetch at the entry point,
         an empty loop stack, the LFSR at its seed, solid background, step
         count 0 and s = 0
       * a prediction pass issues compare reads only, so never a write
       * an element of a test pass is never cut. Under an ABORT held in a
         test pass an instruction is executed only while s = 1, a pause
         ends at once, and where s = 0 and no element is left the close
         slot follows and the run reports ``aborted``. Outside a test pass
         an ABORT stops issue at once
       * the check or close slot ends every test pass that issued a slot,
         no slot follows it in the group, and a test pass that saw an ABORT
         has no check slot
       * the invariants of the induction, each a property of its own: the
         run kind, pass and MODE agree with the ghost, a valid decode
         register holds the decoded facts of its own word, no element or
         pause outlives the run state, a prediction pass element steps
         through compare reads only, the fetch stage stays full through a
         group, and the end slot, test pass, ABORT, empty selection and
         error drain follow the run state
     - k-induction of depth 3 (``smtbmc yices``), 13 to 25 s on two
       cores of a loaded machine, 30 to 84 s with two busy processes
       beside it
   * - seq, replay task
     - the same wrapper with a store whose words 0 to 7 keep one free value
       each for the whole proof, because within the budgets no program
       executes a later word. No hold, ABORT or capture wait, elements of
       one address
     - * no error of any code is raised in a test pass, and every
         instruction it executes keeps program rules 7 to 9 (the prove task
         assumes this)
     - BMC (``abc bmc3``) of depth 20 cycles from reset, 88 to 150 s on
       two cores of a loaded machine, 189 to 469 s with two busy processes
       beside it
   * - fuse_walk
     - fuse load walk of the default build with the macro port, sense
       lengths 1 and 2, any array content (every word read is free, and an
       attempt reads each word at most once), a chain that answers after any
       number of cycles
     - * the words are read in the order of the specification (header,
         commit position, the body only of a committed segment, next
         header), so each at most once, and a segment whose commit position
         is blank is skipped at once
       * an attempt takes at most 4 cycles plus S + 3 per word read besides
         its waits for the chain, so at most 256 x (S + 3) + 4
       * a failed check of the specification ends the attempt corrupt
       * records are streamed only from a segment whose header and commit
         word passed, each after its own instance, order and spare checks,
         with the word and instance that were read
       * the segment and record counts of ``FUSE_IMAGE`` never fall within an
         attempt, so they hold at all ones
       * the interrupted flag of the result is set exactly when the attempt
         skipped a segment (``a_interrupted``)
     - k-induction of depth 2 (``smtbmc bitwuzla``), about 13 s
   * - chain
     - repair controller, chain controller, fan-out tree and three segments
       of 19, 9 and 28 bits (``formal/cfg_chain``, ``CHAIN_LEN`` 56), with
       the wrappers' applied repair registers. Free inputs are the chain
       register accesses, START with or without retest or transparent,
       ABORT, group ends with their masks, the analyses' results, the fuse
       controller's steps in the order the interface allows, core reset and
       ``i_por_n``. The proof follows one chain position of any value, the
       bench every position.
     - * every chain bit is where its rotation has taken it, and a rotation
         of ``CHAIN_LEN`` + 1 shifts leaves every segment as it was unless a
         word was put in its place
       * commands reach every segment exactly 3 cycles after the root, and
         updates reach all wrappers in one cycle
       * the applied words are the ones last captured, loaded or replaced,
         with the fields of absent spares 0
       * SHIFT and PROGRAM collect the expanded segment of their target
       * the window changes only by a host write or a SHIFT
       * ``CHAIN_STATUS`` valid, captured and window are as specified, and
         UPDATE is performed only while valid is 1 and refused otherwise
       * one command at a time and none during a rotation
       * busy until every segment has acted, within 8 cycles for CAPTURE and
         UPDATE and ``CHAIN_LEN`` + 16 for SHIFT and REPLACE
       * a fuse rotation waits at most ``CHAIN_LEN`` + 16 cycles on the
         chain, and each answer to the fuse controller comes only when asked
       * a transparent run seals no group, and ``RA_STATUS.valid`` stays 0
         from its START to the next one, even when the analyses report a
         result
     - k-induction of depth 8 (``smtbmc yices``), about 15 s
   * - hold, hold_tree
     - two wrappers (1 bit, 2 rows) with their fail FIFOs of W + P entries
       and registered hold requests, the fabric and the root register. hold
       has two instances (W = 13, 17 entries), and hold_tree has nine, with
       the two wrappers in different leaves of a two-level tree (W = 14, 19
       entries, the max build's window)
     - * no push into a full FIFO, even when the collector never pops
       * the watched compare result leaves its FIFO with exactly the pop that
         its place predicts, and no other pop carries its tag
       * the fail flags in the return tree are exactly the pushes not yet in
         the fail vector
       * an empty FIFO never holds
     - k-induction of depth 4 (``smtbmc yices``), about 12 s each
   * - fabric
     - fabric of nine wrappers (two tree levels), every slot bit free, the
       root register with the tree's hold and a free collector hold
     - * every wrapper sees the root's slot stream and group mask exactly
         FABRIC_LAT cycles later, idle slots of a hold included
       * a watched slot reaches every member once, at that latency, and no
         wrapper at another time
       * a hold request makes every wrapper see idle slots
         RETURN_LAT + 1 + FABRIC_LAT cycles later
       * fail flags and hold return in RETURN_LAT, and the collector's hold
         reaches the root register in one cycle
     - PDR, about 16 s
   * - fabric_tree
     - the registered fan-out and OR trees of nine wrappers (two levels)
       carrying word requests and 32-bit answers, each wrapper answering
       from a register with a value made of its own index, the word index
       and a free base
     - * every word request reaches every wrapper exactly FABRIC_LAT cycles
         later with all its fields unchanged, and only the addressed wrapper
         answers
       * a content-lost clear reaches the addressed wrapper only, at the
         same latency
       * the answer reaches the root count_lat() cycles after the request,
         the value of the one driver
     - PDR
   * - collector
     - fail collector of three wrappers with the record path modelled at its
       fixed latency, log of 16 records, normal and transparent passes, with
       fail vectors free in both
     - every fail popped once, records back in request order with none lost
       or duplicated, one send per cycle, the tag aligned with its slot, log
       within 16 records, stop at the Nth record only with the record path
       empty, progress in count mode, and ``LOG_OVERFLOW`` and
       ``LOG_TOTAL`` never fall until the next pass, so they hold at all ones.
       A transparent pass pops, logs, counts and holds nothing, and never
       stops.
     - k-induction of depth 4 (``smtbmc yices``), about 25 s
   * - bridge
     - TCK and core halves of the register bridge, TCK at most one sixth of
       the core clock, either side reset at any time, TRST falling between
       clock edges and clearing the TCK side at once
     - a TCK request is performed at most once, no request is invented, the
       request is low while TRST holds the TCK side, and a response that
       claims no reset answers exactly the watched request
     - PDR, about 80 s
   * - fifo, regfile, fuse_port
     - FIFO primitive of 5 entries, register file arbiter with START writes
       and run ends at any time, fuse macro port with lengths 1 to 8
     - * FIFO order, count and flags
       * one access in flight, the answer exactly R cycles after service, no
         starvation, no START accepted while an owner is busy, and
         ``RUN_CYCLES`` stays at all ones until the next START
       * sense and program apart, exact pulses, one result per operation
     - PDR, a few seconds each

Abstractions and limits:

* The sequencer's free inputs stand for the register file, the scheduler,
  fail capture, the hold and the retest hand-over. START comes only while
  idle, ABORT only while busy, and MODE, ``STEP_BUDGET`` and the selections
  are held during a run, as the register file keeps them. Element and pause
  lengths are not bounded by the proof, and stack and program counter errors
  are only ordered against the budget and illegal words. The slot streams
  behind both are checked by unit-seq. The bench runs random programs from
  the real store.
* A transparent START in the seq proof never has retest or a ROM run,
  because the register file refuses those. A test pass replays its
  prediction pass only if the store keeps its words, which the any-word
  store does not. The prove task therefore assumes that a test pass raises
  no error and keeps the program rules, and the replay task checks this
  only within 20 cycles of reset, in which a test pass reaches at most its
  sixth instruction. Longer test passes are checked by the bench, whose
  transparent runs mostly run transparent March C- or end with a rule error.
* In the hold proof a wrapper is a fixed delay of WRAP_FLAG_LAT cycles from
  slot to fail flag, as the RTL pads every read latency to it, and any
  compare read may fail. Pops are free as long as the FIFO holds an entry,
  which the collector proof shows. Fail data and addresses are not carried,
  only the tag bit of the watched entry.
* The fuse walk proof covers one attempt of the walk and the port. The
  controller's retries and its choice between update and clear after the
  last attempt are not in it, and neither is the chain's own rotation time
  of at most ``CHAIN_LEN`` + 16 cycles per streamed segment. The word code
  and the CRC step are the package's functions, which test-fuse-image checks
  against an independent codec. The ghost parser computes the header's
  length check by its own polynomial division. The port takes S + 2 cycles
  per word, one less than the specification allows, and the proof carries at
  most 14 cycles of unused time from one word to the next.
* In the chain proof the fuse controller keeps one mode per rotation, so all
  advances of a rotation either substitute or collect, as the fuse controller
  does. Runs end without errors 1 to 6, and no ROM run is made. A
  transparent START never has retest, because the register file refuses it,
  and a group ends at least two cycles after its pass start, because the
  sequencer's drain is longer. The repair controller judges a group end by
  the pass state of the cycle before, so a group end in the cycle after a
  transparent pass start would be sealed if the run before was not
  transparent. The
  configuration has no instance without spares. A capture is checked against
  the segment's own rule (the analysis valid and its verdict clean or
  repairable). That this rule gives the words that ``RA_VERDICT`` and
  ``RETEST_VERDICT`` name is checked in simulation by the repair
  controller's assertion ``a_capture_rule``.
* The fabric proof checks the broadcast and return trees only. The scheduler
  that forms the group mask is tested by unit-ctrl.
* A saturation property looks at one step of its counter. A counter that
  grows by one stays at all ones, and a counter that can grow by more never
  falls. The property needs no invariant, so PDR and induction prove it from
  any count, including the all-ones values of ``RUN_CYCLES``, ``STEPS`` and
  ``LOG_TOTAL`` that no simulation reaches. ``FAIL_COUNT`` and
  ``FUSE_STATUS.attempts`` have no proof. Their saturation is reached in
  unit-wrap and test-fuse-load, where the assertions ``a_count_saturates``
  and ``a_attempts_saturates`` check it.

CI
==

``.ci/run`` runs lint and elaboration, ``make test``, ``make formal`` beside
the tests, ``make coverage`` and ``make mutants``, and ends with one
``N passed, N failed`` line over all stages.

Each test program, unit testbench run, formal bench and CI stage after the
tests runs through ``scripts/run_limited.sh``. It stops the run at a
wall-clock limit and closes the run's log with its exit status.
``scripts/summarize.sh`` then judges the log. A run ends cleanly when all of
these hold:

* its log holds exactly one count line, with at least one case;
* its exit status is 0, or it is non-zero and the count line has failed cases
  (the C++ programs exit with 1 on a failed case, the Verilog testbenches with
  0 after ``$finish``);
* only Verilator's end of simulation, make's report of a failed recipe and the
  exit status follow the count line;
* no ``FAIL`` line is printed when no case failed.

The failed cases of a run that ended cleanly are counted from its count line.
Every other end counts as one failed case, whatever the count line says. This
covers a crash or any other signal, a time-out, a build failure, a missing or
second count line, ``0 passed, 0 failed`` and anything printed after the
count line, such as ``%Error``.

.. list-table::
   :header-rows: 1

   * - run
     - wall-clock limit
   * - top-level suite, make of a unit testbench folder (``SUITE_LIMIT``)
     - 3,600 s
   * - one unit testbench run (``RUN_LIMIT``), one formal bench
       (``SIM_LIMIT``)
     - 1,800 s
   * - one mutant row (``scripts/mutants.py run --timeout``)
     - 1,800 s
   * - CI stage formal
     - 7,200 s
   * - CI stage coverage
     - 3,600 s
   * - CI stage mutants
     - 14,400 s

A proof passes only when sby reports PASS for each of its tasks, and the tasks
of its ``.sby`` file must be those of ``TASKS_<proof>`` in
``formal/Makefile``. ``make coverage`` fails on a bullet in the Cover points
section that is not a ``*`` followed by a cover point name in double
back-quotes, alone or before a colon and its description.

``dv/known_failures.txt`` lists failing cases by suite (or CI stage) and case
name, each with its reason in ``doc/known_issues.rst``. A listed case is
counted as failed, but it fails neither ``make test`` nor CI. Only the failed
cases of a run that ended cleanly can be listed. A listed case that passes or
is missing from its suite's output fails, and so does an entry that names no
suite of the CI run. The final line of ``.ci/run`` counts the known failures
as failed, the lines above it name them, and the run exits with 0 only when
every failure is a known one.

A mutant is killed when a run of its target ends with a failed case, with an
assertion stop of a Verilog testbench (``%Error: ... Verilog $stop`` and exit
status 1), or after the cycle watchdog message that its harness or testbench
prints. A build error, a wall-clock time-out, a crash and a signal from
outside, such as the out-of-memory killer, are no kill, and the row counts as
not run. Each row's make and each eqy proof runs in a session of its own, and
every process of that session is killed when the row ends or times out,
including the benches that ``timeout`` moved to process groups of their own.
