=============
Design review
=============

We reviewed the plan before any design work by working concrete cases through
it. Every fault below was fixed in the architecture, and the fix is part of
the specification. DR rows come from the first pass and SR rows from a second
pass over the plan. The last column names the suites, cases, proofs and runs
that cover each row. A suite is a target of ``make test``, and a case is named
in parentheses.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Label
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Four instances with different column mux in one group (4096 as 1024x4,
       2048 as 256x8, 1024 as 256x4, 512 as 64x8). Central row and column
       counters sized to the largest rows times the largest column mux give
       8,192 slots per element, so March C- takes 81,920 cycles instead of
       about 41,024. In complement mode a 512-word instance in a 1024-word
       group visits every address twice and fails falsely.
     - high
     - Address counters sit in each wrapper with the instance's own limits.
       The central part only counts slots up to the group's largest length.
       Complement and 2^i sequences are per instance, each address once.
     - test-top (``targets`` with instances 0 to 3 in one group,
       ``last_word_down``), test-top-model (``ucode_all_default`` over
       every address mode, ``mixed_shapes_down``), unit-wrap, test-campaign
   * - DR-2
     - A fabric node that stalls on its own children lets a sibling subtree
       run one or two slots ahead. Fail flags of different slots merge into
       one vector, records carry the wrong tag, and a stopped run logs
       differently from a straight one.
     - high
     - Fixed-latency fabric with a single registered hold at the root.
     - unit-ctrl (fabric latency and member alignment on 8 and 32
       wrappers), proof ``fabric`` (``make formal``)
   * - DR-3
     - Stop after one record, with two instances failing on alternate slots.
       Each wrapper keeps accepting until its own FIFO is full, so far more
       non-zero slot vectors reach the collector than its FIFO can take, and
       fails are lost or mislabeled.
     - high
     - Only non-zero vectors enter the vector FIFO, which is part of the hold
       loop. Every FIFO has room for the whole hold window. Stop drives the
       root hold directly.
     - hold protocol model (``make model``), test-diag
       (``dr3_alternate_slots``, ``t2_garbage_stop_one``), test-diag-max
       (``dr3_alternate_slots``), proofs ``hold`` and ``hold_tree``
   * - DR-4
     - The log holds 15 records and one slot fails in instances 2 and 9.
       Logging instance 2 fills the log, then count mode consumes the whole
       vector, counting 17 fails for 16 and popping wrapper 2 twice.
     - medium
     - A vector bit is cleared as its record is logged. Only the bits left
       are counted and popped.
     - test-diag (``t3_log_one_short``, ``dr4_three_instances``),
       test-diag-max (``t3_max_instances_2_9``)
   * - DR-5
     - Two spare rows, one spare column and a four-cell store. Rows 10 and 20
       each have two faulty bits that never fail in the same read, then row
       30 has one. The store overflows and the instance is called
       unrepairable, although rows 10 and 20 plus one column repair it. With
       no spare rows the store is empty and one stuck cell is unrepairable.
     - high
     - Must-repair per line over accumulated distinct cells against the
       spares still free. Promoted lines leave the store, the column rule runs
       before a cell is stored, and an instance lacking one spare kind needs
       no store.
     - unit-ra (``dr5_store_*``, ``one_stuck_cell_*``)
   * - DR-6
     - Wafer sort fuses spare row 0 onto row 100. At final test a new defect
       on row 200 takes spare row 0 again, which undoes the repair of row
       100, and the appended record overrides the first.
     - high
     - Each analysis starts from the applied repair and reports the merged
       word.
     - unit-ra (``dr6_seed_kept``), test-fuse-program (``program_sessions``)
   * - DR-7
     - An odd number of TAP accesses, then Test-Logic-Reset or a core reset
       alone. The toggle of the side in reset returns to 0, the other side
       sees an edge and performs the last request again, a START for example.
     - high
     - A one-sided reset never creates a request edge. A request that meets
       a reset is performed at most once and its response says so. The
       handshake is now four-phase (SR-5).
     - unit-tap (``dr7_odd_accesses_then_tms_reset``,
       ``dr7_odd_accesses_then_trst``, ``dr7_odd_accesses_then_core_reset``),
       test-top (``no_repeat_across_reset``)
   * - DR-8
     - Repair loaded at power-on, functional traffic running, then
       ``i_rst_n`` pulses alone. Soft repair is cleared and repaired rows
       return bad data without any sign.
     - high
     - Applied repair and its valid flag reset only on ``i_por_n``, and
       ``o_repair_valid`` reports it.
     - test-repair-reset (``resets_repaired_rows``), test-fuse-load
       (``core_reset_keeps_repair``)
   * - DR-9
     - Final-test programming of a second segment stops after its header
       (reset, power loss or weak bits). The load refuses the whole image for
       good, the wafer-sort repair is lost, and the weak bits cannot be
       pulsed again.
     - high
     - The commit word is programmed last. A segment without it is skipped
       by its length and flagged. A word may be pulsed again while it has no
       bit outside its target.
     - test-fuse-cut-sweep (``program_cut_power``, ``program_cut_core_reset``,
       ``program_cut_recoverable``), test-fuse-program
       (``program_weak_stray``)
   * - DR-10
     - Four flips turn a header of data weight 1 (codeword weight 4) into a
       blank word. A loader that stops at the first blank word applies only
       the older segment and raises no flag.
     - high
     - The image ends at the first blank header position and every later
       word must be blank. The header has a tag and is covered by the CRC.
       The commit word is a high-weight constant.
     - test-fuse-load (``header_cases``)
   * - DR-11
     - Forming the first group one instance per cycle adds about 30 cycles,
       and waiting for the repair search about 100, against 64 cycles of
       overhead allowed for March C-.
     - medium
     - The first group is formed while idle. Done does not wait for the
       search, and verdicts have their own valid bit.
     - test-top (``targets``), unit-seq (``march_cm_4096_cycles``),
       test-repair-ra and test-repair-ra-b (``ra_maps_a``, ``ra_maps_b``, which check
       ``RA_STATUS.valid`` after done and an unchanged ``RUN_CYCLES``)
   * - SR-1
     - A core reset during the power-on fuse load. Only the release of
       ``i_por_n`` starts the load, so once ``i_rst_n`` rises nothing starts
       it again. Repair stays cleared and ``o_repair_valid`` stays low, and
       an integrator waiting for it never starts traffic.
     - high
     - A load-pending flag that only ``i_por_n`` sets and only a finished
       load clears. The load starts or restarts whenever the flag is set and
       core reset is released.
     - test-fuse-load (``resets_during_load``), test-chain-reset
       (``power_on_load_resets``)
   * - SR-2
     - Row 5 fails and gets spare row 0, which is itself faulty. In the
       retest the analysis is seeded and row 5 fails again. Treated as
       covered, the fail is dropped and the word is called good. Counted only
       as a used spare, row 5 also takes spare row 1, so two spares serve one
       address. Either word can be fused and a bad row ships.
     - high
     - Seeded lines are kept apart from lines promoted in the current pass.
       Any fail on a seeded line makes the instance unrepairable.
     - unit-ra (``seeded_row_fails``, ``seeded_col_fails``),
       test-repair-retest (``retest_faulty_spare``)
   * - SR-3
     - Programming is cut after two bits of a new header are burnt. At the
       next power-on the header has a double error and no known length, so
       the image is corrupt and the valid older segment is not applied. The
       header can only be rewritten to a value containing both bits, so the
       die is lost. A cut inside a record word clashes with the rule that
       every word must decode.
     - high
     - Skipped segments are exempt from decode and CRC checks. RECOVER burns
       a partial header to all ones, which the loader skips as one void word.
       An all-one array is still corrupt.
     - test-fuse-cut-sweep (``program_cut_power``, ``program_cut_core_reset``,
       each with RECOVER and a later PROGRAM)
   * - SR-4
     - A segment of length 7 at words 7 to 13 gets the four flips of length
       bit 3 and the three check bits that cover it. This is a valid
       codeword of length 15, and its commit position (word 21) is blank. The
       segment is taken as interrupted and skipped without a CRC check, and
       the older segment is applied alone. Three of the four flips miscorrect
       to the same result.
     - high
     - When a commit position is blank, the segment's whole span is searched
       for the commit constant. If it is found, or the span runs past the end
       of the array, the image is corrupt and nothing is applied. Replaced
       by the header length check of LR-1, which the four flips break.
     - test-fuse-load (``header_cases``, four-flip header of another length)
   * - SR-5
     - Both bridge sides reset together with a toggle handshake in which each
       side adopts the other's level. The request toggle is 1 and the core
       state 0, both resets end within the synchronizer delay, and the core
       performs an access that nobody requested. In a netlist started from X
       each side copies the other's X and the handshake never becomes known.
     - high
     - Four-phase handshake with both levels reset to 0. After a core reset
       a request that is already high is acknowledged with ``met_reset`` and
       not performed, and the TAP side waits for acknowledge low.
     - unit-tap (``both_resets_together``)
   * - SR-6
     - TCK stops in Shift-DR, ``i_trst_n`` pulses low and is released with
       TMS high. With a synchronized TRST the controller has not reached
       Test-Logic-Reset, and the following TMS sequence 0, 1, 0, 0 ends in
       the wrong state whether or not the synchronizer kept the pulse.
     - medium
     - ``i_trst_n`` clears the TAP state and IR asynchronously, without a
       release synchronizer, as IEEE 1149.1 requires. Bridge registers keep
       a synchronous reset. This is the only exception to the synchronous
       reset rule.
     - unit-tap (``async_trst_in_shift_dr``)

Findings while building
=======================

Building the option units showed six more cases. Each was worked through the
same way and fixed in the specification and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Label
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - BR-1
     - A memory that fails on every read, in count mode. The collector decides
       only on the head of its vector FIFO and a wrapper counts a popped entry
       as used until the next cycle, so the wrapper FIFOs reach their hold
       level and 8,192 slots take 11,548 cycles, though count mode must not
       wait.
     - medium
     - With the vector FIFO empty the collector decides on the arriving
       vector, and a wrapper counts an entry popped in the same cycle as
       free. The hold model carries both rules (``make model``).
     - test-diag-garbage (``garbage_saturation``), test-diag
       (``t1_no_hold``, ``count_mode_no_wait``), hold protocol model
       (``make model``)
   * - BR-2
     - A power cut while the commit word itself is programmed leaves a commit
       word that is neither blank nor exact. The load calls the image corrupt
       for good and RECOVER writes nothing, which breaks DR-9.
     - high
     - RECOVER also completes a partial commit word whose segment passes
       every other check and which only blank words follow.
     - test-fuse-cut-sweep (``program_cut_power``, cut after every pulse)
   * - BR-3
     - A ROM run leaves the first group's member bits on the fabric, so SRAM
       wrappers act on the ROM read slots while their ports are functional.
     - medium
     - The fabric's member bits are gated by the SRAM run state.
     - test-rom (``rom_clean`` with every SRAM port checked functional),
       wrapper assertion ``a_no_test_access_in_functional``
   * - BR-4
     - The default build with HAS_DIAG overridden to 0 at the top keeps the
       wrapper FIFOs, which nothing pops, so a run with a few fails holds for
       good.
     - high
     - The wrappers take HAS_DIAG from the top, not from the build package.
     - test-option-no-diag (``no_diag_march``, March C- with faults)
   * - BR-5
     - The latency table put every memory access at t + FABRIC_LAT + 3,
       while the wrappers pad their receive stage so that read data returns
       in the same cycle for read latencies 1 to 3.
     - low
     - The table gives t + FABRIC_LAT + 6 - read latency.
     - test-diag (``port_alignment``)
   * - BR-6
     - The repair chain was a register array inside the chain controller.
       Every analysis sent its 94-bit word to the controller in parallel, and
       the controller drove a 94-bit segment bus back to every wrapper, about
       6,000 wires at 32 instances converging on one block.
     - high
     - Serial segments beside the wrappers, each holding only the spares of
       its instance, in one loop through the controller. Between an instance
       and the controller only the verdict, valid, busy and the serial data
       pass, and commands reach the segments through a registered fan-out
       tree. The change was reviewed again (CR rows below).
     - test-chain-serial and test-chain-serial-max (``chain_length``,
       ``replace_shift_update``, ``full_rotation``, ``absent_fields``),
       unit-chain on the default, max and pnr builds, proof ``chain``

Review of the serial repair chain
=================================

Moving the chain into serial segments beside the wrappers changed the
architecture, so the new plan was reviewed the same way, with only the
requirements and the changed part of the plan. CR-3 to CR-5 were already
handled by the specification and are kept as checks of the serial chain.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Label
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-1
     - The chain runs from the controller through segment 0 up to segment
       N - 1 and back. A fuse segment with records for instances 3 and 12
       cannot be streamed in one rotation, because segment 12 reaches the
       controller before segment 3. PROGRAM, taking records as they pass,
       writes them in descending order, while the load expects them
       ascending.
     - high
     - The chain runs from the controller through segment N - 1 down to
       segment 0, so segments leave and re-enter it in ascending instance
       order, the order of the records of a fuse segment. A record out of
       order, or a repeated instance, makes the image corrupt.
     - test-chain-fuse (``program_first_last``, ``record_order``), unit-fuse
       (``load_out_of_order_corrupt``, ``load_repeated_instance_corrupt``)
   * - CR-2
     - After CAPTURE a rotation is cut by a core reset at bit 1,000, or the
       reset clears the chain, and the host then writes UPDATE. Shifted or
       zero segments become the applied repair of every instance under
       functional traffic. REPLACE of one instance after a core reset,
       followed by UPDATE, wipes the applied repair of every other instance.
     - high
     - The chain content has a valid state (``CHAIN_STATUS.valid``), set by
       CAPTURE or by a load that ends with an update, kept across finished
       rotations and cleared by core reset and by the clear of a load.
       UPDATE is refused while it is 0. CAPTURE is accepted without valid
       analysis and then takes the applied word of every instance. A
       rotation always completes once started.
     - test-chain-reset (``core_reset_rotation``,
       ``core_reset_tap_update``), test-chain-reset-max
       (``max_core_reset_rotation``), test-chain-serial
       (``valid_after_resets``, ``replace_after_reset``), proof ``chain``
   * - CR-3
     - Repair and retest at wafer sort gives a clean retest verdict, so a
       PROGRAM that counts repairable verdicts writes no record and the part
       loses its repair at the next power-on.
     - high
     - PROGRAM takes every instance whose test or retest verdict of the last
       run is repairable and neither is unrepairable, with its latest merged
       word. The controller keeps both verdicts of every instance.
     - test-chain-fuse (``retest_program``), test-audit-repair
       (``program_after_retest``)
   * - CR-4
     - ``i_por_n`` is released while ``i_rst_n`` is still low, or a core
       reset comes in mid-load. The load never runs again, and a START
       during the load seeds the analysis from an empty applied repair,
       which is DR-6 again.
     - high
     - The load-pending flag of SR-1 restarts the load after every core
       reset, and START and chain commands are refused while the fuse
       controller is busy.
     - test-chain-reset (``power_on_load_resets``, ``core_reset_load``),
       test-chain-reset-max (``max_power_on_load_resets``), test-fuse-load
       (``resets_during_load``), test-repair-chain (``chain_fuse_busy``)
   * - CR-5
     - A seeded spare row is itself faulty, and the search covers the fail at
       the repaired address with a second spare row on the same address.
     - medium
     - A fail on a seeded row or column makes the instance unrepairable
       (SR-2), so no merged word enables two spares of one kind on one
       address. The analysis asserts this on every merged word.
     - unit-ra (``seeded_row_fails``, ``seeded_col_fails``), assertion
       ``a_no_twin_spare`` of ``cmb_ra`` in every suite that runs with
       assertions on

Review of the RTL
=================

Before the release the RTL itself was read against the specification, unit
by unit, and each suspected fault was turned into a test case first. The
rows below are the faults that the cases confirmed. The structural points of
the same reading that stay open are listed in ``doc/known_issues.rst``
(timing of paths across units and the clock-domain constraints).

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Label
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RR-1
     - An ABORT accepted in the cycle in which the retest hand-over gives its
       capture or update. The specification did not say whether that step
       completes, and a one-cycle sweep had never checked the outcome.
     - medium
     - The Retest section gives the cycle of every hand-over step in
       register and pin terms and the outcome of an ABORT in each cycle. A
       step given in the accepted cycle completes, so the applied repair is
       the old or the captured one for every instance alike.
     - test-retest-abort (``retest_abort_sweep``)
   * - RR-2
     - An ABORT accepted in the first cycle of the retest pass dropped the
       pass's clear slot, so ``FAIL_COUNT`` kept the test pass values while
       ``INST_FAIL`` and the log described the retest pass.
     - medium
     - The retest pass sends its clear slot under an ABORT.
     - test-retest-abort (``retest_abort_sweep``), unit-seq
   * - RR-3
     - TRST, or the Test-Logic-Reset state, reset the TCK registers outside
       the controller through a release synchronizer only, so its assertion
       could reach them anywhere in a TCK cycle.
     - high
     - The TCK reset passes a two-stage synchronizer on assertion and
       release. Capture-DR comes three edges after Test-Logic-Reset at the
       earliest, so the delay never meets a scan. RH-3 later made TRST
       assert the bridge's handshake state directly, released through the
       synchronizer.
     - unit-tap (``idcode_after_one_tlr_edge``), assertions
       ``a_tck_rst_*`` of ``cmb_tap_access``, test-access
   * - RR-4
     - ``i_rst_n`` and ``i_por_n`` were combined by an AND in front of one
       synchronizer into TCK, which can glitch when one pin rises as the
       other falls.
     - medium
     - Each pin has its own synchronizer, and the TCK side combines them
       after it.
     - proof ``bridge``, assertions ``a_pins_seen_*`` and
       ``a_por_seen_low`` of ``cmb_bridge_tck``, test-access
   * - RR-5
     - A REGACC capture while the core was in reset showed
       ``core_reset`` = 0 unless a command had been refused.
     - medium
     - The capture shows ``core_reset`` = 1 while either reset pin is low,
       added to the stored response.
     - unit-tap (``status_poll_in_core_reset``), test-access
       (``tap_core_reset_bit``)
   * - RR-6
     - A refused or failed APB write returned the last read data of either
       host on ``o_prdata``, and so did a transfer open when a core reset
       arrived.
     - medium
     - ``o_prdata`` is 0 except in the ``o_pready`` cycle of a good read.
     - unit-ctrl, test-access (``apb_refusals``, ``apb_rst_open``,
       ``apb_por_open``)
   * - RR-7
     - The APB slave's record that an access phase met a core reset was not
       cleared when a second reset began in the cycle after the PSLVERR, or
       when the master dropped the transfer inside the reset. The next
       transfer set up inside the reset was then refused.
     - medium
     - The record ends with the access phase that met the reset, also inside
       the reset.
     - unit-ctrl

Review of the release hardening
===============================

Reading the release sources as a chip team would before tape-out gave four
findings about structure rather than function. The architecture was changed
for each, and one reviewer worked cases through the changed plan (HR-1 to
HR-5). Every row names the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Label
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RH-1
     - Every wrapper's fail FIFO head (failing bits and address, up to 162
       bits) and every ``FAIL_COUNT`` ran in parallel into the collector and
       the register file in one cycle, more than 5,000 wires in the max
       build from wrappers spread over the die.
     - high
     - Pops reach the wrappers through a registered fan-out, the popped
       entry returns up a registered OR tree, and ``FAIL_COUNT`` reads
       return through a registered tree of their own. Hold requests leave
       registers. Every fail FIFO holds W + P entries.
     - unit-wrap, proofs ``fabric_tree``, ``hold``, ``hold_tree``,
       ``collector``, test-diag*, test-harden
       (``garbage_march_timing``, ``count_read_during_pops``)
   * - RH-2
     - Register access turned around combinationally from the register
       file through the option blocks and back, so the unit layouts did not
       add up to the clock period.
     - high
     - Every owner registers the request and answers from a register, one
       access is in flight, and APB inserts R wait states. Every other
       signal between units leaves a flop or enters one with no logic in
       front, on at least one side. The group end, next group and done
       leave flops one cycle after the drain, and each analysis takes its
       seal from a flop.
     - unit-ctrl, unit-chain, unit-fuse, unit-seq, proofs ``regfile``,
       ``chain``, ``fuse_walk``, ``seq``, test-access, test-meet
       (``abort_meets_seal``), test-retest-abort (``abort_at_seal``),
       test-harden (``tap_load_apb_start``, ``abort_group_change_apb``,
       ``abort_run_end``), the boundary audit of ``syn/timing.rst``
   * - RH-3
     - The TCK side of the bridge reset only on TCK edges, so the
       specification required ``i_trst_n`` low for four running TCK edges
       before the core resets ended. With TCK still, the core sampled an
       unknown request level.
     - high
     - ``i_trst_n`` clears the TAP controller, the IR and the bridge's TCK
       handshake state without a clock edge. The power-up order rule is
       gone.
     - unit-tap (``power_on_with_tck_still``,
       ``trst_with_tck_stopped_in_every_state``), proof ``bridge``,
       ``make xcheck-rtl`` (``+tck_still``), test-harden
       (``tck_still_core_reset``)
   * - RH-4
     - An ABORT accepted in the cycle after a START left every
       ``FAIL_COUNT`` at the previous run's value while ``INST_FAIL`` and the
       log cleared.
     - medium
     - The accepted START clears every count through the count tree.
     - unit-ctrl, test-harden (``abort_after_start_counts``), test-audit-spec
   * - HR-1
     - ``FAIL_COUNT`` reads share the record OR tree, and a read of
       instance 5 meets a pop of instance 3 in the same cycle.
     - high
     - ``FAIL_COUNT`` has a registered tree of its own.
     - proof ``fabric_tree``, test-harden (``count_read_during_pops``)
   * - HR-2
     - TAP FUSE_CMD LOAD served in cycle c and APB START in c + 1 both take
       effect, because the fuse controller's busy is seen only at c + 3.
     - high
     - One access is in flight, and the next is served only after the
       previous response has returned.
     - unit-ctrl (LOAD and START from the two hosts), proof ``regfile``
       (``a_start_not_owner_busy_f``, ``a_run_or_owner_f``), test-harden
       (``tap_load_apb_start``)
   * - HR-3
     - With TCK stopped, a synchronized TRST release holds the controller
       in Test-Logic-Reset for the first edges, so TMS 0, 1, 0, 0 ends in
       Run-Test/Idle.
     - medium
     - The controller and IR are asserted and released directly by TRST.
     - unit-tap, test-harden (``trst_tck_still_shift_dr``)
   * - HR-4
     - TRST clears the command register while the core's synchronizer
       already holds the request, and the core writes a command nobody sent.
     - high
     - TRST clears only the controller, IR, request level and stored
       response. The command register and synchronizers have no reset.
     - unit-tap (``trst_swept_over_a_write``), proof ``bridge``
       (``a_no_invented_f``)
   * - HR-5
     - With a registered pop and hold, a garbage memory in count mode holds
       at 16 entries again and again, and the last March C- element takes
       about 7,900 cycles.
     - medium
     - Every FIFO holds W + P entries, and every hold source is registered
       and counted in W.
     - unit-wrap (full-rate drain), test-harden (``garbage_march_timing``)

Review of transparent runs
==========================

Transparent runs changed the sequencer, the wrapper and the register map, so
the plan was reviewed again by one reviewer with the requirements, the
architecture and the plan of the feature, and the microcode, background and
slot timing sections of the specification. The turnaround G, the cycle
budget and the March order were recomputed and hold. The rows below are the
faults the reviewer showed, each fixed in the specification before the RTL
was written.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Label
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR-1
     - E0 = up(r pol 0, w pol 1), E1 = up(r pol 0, w pol 0). A rule that
       only asks for a last write of pol 0 accepts it, and in the test pass
       E1 reads ~c, keeps it and writes it back, so every word ends inverted
       and the instance fails falsely.
     - high
     - The sequencer tracks the memory state s per write. Every read must
       have pol equal to s (error 8), every element must begin with a read
       (error 7), and s must be 0 at every loop boundary and at END
       (error 9), all checked in the prediction pass before any write.
     - test-trans (``trans_tr1_rule_8``, ``trans_rule_errors``), unit-seq,
       test-model
   * - TR-2
     - STEP_BUDGET = 7 with transparent March C- (six steps per pass). The
       prediction pass finishes, the test pass writes ~c everywhere in its
       first element, and the next instruction raises the step-budget error,
       leaving the memory inverted.
     - high
     - The test pass starts as a group starts (entry PC, empty stack, LFSR
       seed, step count 0), so it replays the instruction stream that the
       prediction pass finished. An assertion states that no error arises
       in a test pass.
     - test-trans (``trans_tr2_step_budget``, budgets 7 and 5), unit-seq,
       sequencer assertions ``a_no_test_pass_error`` and
       ``a_test_pass_replays``
   * - TR-3
     - E0 up(r c, w ~c), REP 0xFFFF { PAUSE max }, E4 up(r ~c, w c). An
       ABORT held until the memory is back at c waits 2^48 cycles.
     - high
     - Fixed by TR-1, because loops need s = 0 at their boundaries. In
       addition a PAUSE ends at once while an ABORT is held.
     - test-trans-abort (``tr3_pause_abort_apb``, ``tr3_pause_abort_tap``,
       ``tr3_second_abort``), unit-seq
   * - TR-4
     - A 64-bit instance with an address-decoder fault (addresses 5 and 6
       reach cell 6). Every error inverts the whole word, and a fold of 64
       bits into 32 gives zero, so the instance passes although March C-
       catches it.
     - high
     - One 32-bit MISR per 32-bit lane of the word.
     - test-trans (``trans_tr4_address_decoder``), test-model, unit-wrap
   * - TR-5
     - A byte write instance with BYTE_MASK excluding byte 0 and no fault.
       Byte 0 is never written and keeps c, the prediction compresses ~c for
       it and the test pass c, so every r ~c read fails falsely.
     - medium
     - Both MISR inputs are ANDed with the byte compare mask.
     - test-trans (``trans_tr5_byte_mask``), test-model, unit-wrap

Review after layout
===================

Reading the laid-out release as a chip team would before tape-out gave four
findings (LR-1 to LR-4), and the gate-level run after their fixes gave a
fifth (LR-5). Each was fixed in the RTL or the constraints, and every row
names the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Label
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR-1
     - A PROGRAM fails verify or is cut before its commit word while its
       body holds 0xF3CF3CF3, as record word 1 or 2 of spare rows written by
       a host REPLACE, or as a CRC word of that value. The commit position is
       blank, so the load searches the segment's span for the commit
       constant, finds it and calls the image corrupt. Every later load fails
       for good, and the earlier segments are lost at power-on.
     - high
     - Header bits 15:8 hold a CRC-8 of the length, which keeps valid
       headers six bits apart, so the search for the commit constant is not
       needed. A segment whose commit position is blank is skipped without
       reading its body.
     - test-fuse-image (``header_distance``, ``interrupted_body``),
       test-fuse-program (``failed_append_commit_record``,
       ``failed_append_after_good``, ``failed_append_twice``,
       ``failed_commit_record_word``, ``failed_append_last_words``),
       test-fuse-load (``cut_segment_body``), test-fuse-cut
       (``program_cut_after_commit_record``,
       ``recover_after_failed_append``), unit-fuse
       (``image_format_example``,
       ``load_cut_segment_commit_in_record_word``,
       ``load_cut_segment_commit_in_crc_word``), proof ``fuse_walk``
       (``a_interrupted``)
   * - LR-2
     - After a program counter range error of a reserved built-in algorithm
       (5 to 7), ``PC`` read 0x037 instead of 0.
     - low
     - The fetch's decode register takes entry 0 on a range error, for
       every program source.
     - test-pc-width (``pc_range``, and the other ``pc_`` cases for
       every stop the specification gives a PC for), unit-seq
   * - LR-3
     - The core and power-on reset synchronizers and the AND of the two
       reset pins sat in ``cmb_top``, which no layout contains, so no run
       timed the reset release.
     - medium
     - A unit of its own, ``cmb_reset``, holds them and drives both resets
       from the last synchronizer flop. Its layout times the release up to
       its outputs, and every other unit layout from its reset ports.
       ``make pnr`` fails a layout in which the release has negative slack
       or is not timed.
     - ``make pnr`` ("reset" lines, figures in the README), test-top
       (``release_`` cases, ``rst_in_run_cycles``, ``por_in_run_cycles``,
       ``rst_in_power_on_load``), test-pnr, mutant M83
   * - LR-4
     - The minimum delays between units did not add up. Every input took
       5 % of the period (111 ps) of hold credit, while outputs had 0, so no
       driver guaranteed the credit that its receivers took. A path could
       meet hold in both unit layouts and fail between them.
     - medium
     - Between units the driver's minimum output delay is −4 % of the
       period and the receiver's minimum input delay 4 %, so the driver
       holds its output for what the receiver takes and the two sides add
       up. Pins keep 5 % on inputs and 0 on outputs (Synthesis and timing,
       Port budgets).
     - ``make pnr`` (hold slack per unit in the README)
   * - LR-5
     - March C- on the netlist of the layout top, started from X. At START
       the run state of the sequencer went unknown and the run ended with
       ``done`` and ``busy`` unknown. The loop frames had no reset, the top
       frame feeds the loop outputs while the stack is empty, and the
       netlist's reconvergent logic let the unknown frame through, although
       the RTL masks it.
     - high
     - The loop frames are reset with the rest of the sequencer.
     - ``make xcheck`` (both runs), ``make gate``, unit-seq, test-top

The clock skew between the units is not in the port budgets (Known issues,
Timing).
