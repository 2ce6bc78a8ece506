=========================
Coesfeld-MBIST interface
=========================

Design
======

Coesfeld-MBIST is a programmable memory BIST and repair block. One microcoded
controller tests up to 32 SRAM instances of mixed shapes, each up to 64K words
by 144 bits, and up to four ROMs. It logs fails, works out a repair for each
instance (up to four spare rows and two spare columns), applies it through a
serial repair chain and keeps it in a one-time-programmable fuse array.

Two hosts reach the same register file. An IEEE 1149.1 TAP on TCK serves the
tester, and an APB4 slave on the core clock serves software in the field. A
run starts from a register write. The sequencer fetches instructions from the
loadable microcode store or from the built-in algorithm ROM and issues one
operation slot per cycle. A fixed-latency fabric broadcasts each slot to all
wrappers of the current group, and each wrapper walks its own address space,
expands the background, drives its memory and compares the read data.

::

     i_tck i_tms i_tdi i_trst_n              i_p* (APB4)
          |                                      |
   TCK  +-v-----------+                    +-----v------+
        | TAP, IR, DR |                    | APB4 slave |  HAS_APB
        +-----+-------+                    +-----+------+
              | four-phase bridge                |
   -----------+----------------------------------+-------------- i_clk
        +-----v----------------------------------v-----+
        |                 register file                |--> o_irq
        +----+-----------------+--------------------+--+    o_busy o_done o_fail
             |                 |                    |
      +------v------+   +------v-----+    +---------v--------+
      | sequencer   |   | scheduler  |    | fail capture     |  HAS_DIAG
      | ucode store |   | groups,    |    | collector,       |
      | alg ROM     |   | budget     |    | 16-record log    |
      +------+------+   +------+-----+    +---------^--------+
             | slots, hold     | group              | fail records
      +------v-----------------v-----+              |
      | broadcast fabric             |--------------+
      | fixed latency, root hold     |<-- fail flags, hold requests
      +------+-----------------------+
             |
      +------v-------------------+        +---------------+
      | memory wrapper x N       |------->| SRAM i        |
      | counters, background,    |<-------|               |
      | mux, compare, fail FIFO, |        +---------------+
      | repair analysis, segment |<------ i_fn_* (functional)
      +------+-------------------+
             | serial repair chain                       HAS_REPAIR
      +------v------+      +-------------+
      | chain ctrl  |<---->| fuse ctrl   |<----> fuse macro (o_fuse_*)
      +-------------+      +-------------+
      | ROM wrapper x R, MISR   |------> ROM r               HAS_ROM
      +-------------------------+

Builds
======

Build options
-------------

The options are parameters of ``cmb_top`` and take their defaults from the
build's configuration package ``cmb_cfg_pkg``. The port list is the same in
all builds. An option that is off removes its logic, its registers become
unmapped, and its outputs are driven as below.

.. list-table::
   :header-rows: 1

   * - Option
     - Removes
     - Seen at the ports and registers when off
   * - ``HAS_REPAIR``
     - Redundancy analysis, repair chain, fuse controller, wrapper repair
       registers
     - Registers 0x060 to 0x0DF unmapped. ``MODE.retest`` reads 0.
       ``o_mem_repair`` and fuse outputs are 0. ``o_repair_valid``
       is high whenever the synchronized ``i_por_n`` is released.
   * - ``HAS_DIAG``
     - Wrapper fail FIFOs, collector, vector FIFO, fail log, stop and resume
     - Registers 0x040 to 0x05F and 0x100 to 0x1FF unmapped.
       ``MODE.stop_en`` and ``MODE.stop_n`` read 0. ``CTRL.RESUME`` is always
       refused. ``FAIL_COUNT`` and ``INST_FAIL`` remain.
   * - ``HAS_ROM``
     - ROM wrappers and MISRs
     - Registers 0x0E0 to 0x0FF unmapped. ROM ports pass the functional side
       through. A START with ``MODE.src`` = ROM test is refused.
   * - ``HAS_TRANSPARENT``
     - Prediction pass, program rules and turnaround of the sequencer,
       content register and signatures of the wrappers
     - Registers 0x200 to 0x3FF unmapped. ``MODE.transparent`` reads 0.
       ``START_ERR`` reads 0.
   * - ``HAS_APB``
     - APB4 slave
     - APB inputs are ignored. ``o_pready`` is 1, ``o_pslverr`` is 1 and
       ``o_prdata`` is 0 at all times, in reset too, so a stray access
       completes with an error instead of hanging the bus.

Shipped builds
--------------

Each build has its own file list and configuration package. ``FABRIC_LAT`` is
the fabric depth in cycles (see `Slot pipeline and latencies`_).

.. list-table::
   :header-rows: 1

   * - Build
     - SRAM instances
     - ROMs
     - Options
     - ``FABRIC_LAT``
     - Purpose
   * - default
     - 8, see below
     - 1 (1024 x 32, read latency 1)
     - all
     - 1
     - The shipped build.
   * - lean
     - 3 (1024 x 32, 384 x 16, 256 x 72), no spares
     - 1 port, passed through (``BUILD.NUM_ROM`` reads 1)
     - none
     - 1
     - Smallest configuration.
   * - max
     - 32, up to 65536 x 144
     - 4
     - all
     - 2
     - Limits of all fields.
   * - pnr
     - 8 ASAP7 fakeram macros (3 x 256x32, 2 x 64x21, 2 x 128x64,
       1 x 2048x39) as instances 0 to 7 in this order, read latency 1,
       weights 4, 4, 4, 2, 2, 8, 8, 5, identity column and bit maps, no
       spares, column mux 1
     - 1 port, passed through (``BUILD.NUM_ROM`` reads 1)
     - repair, diagnostics, APB, transparent runs
     - 1
     - Layout. Repair ports are tied off at the layout top.

Default build instances
-----------------------

``aw`` is the packed address width (bank, row and column field widths added,
see `Address sequences`_). Column maps are identity (``c``) or gray
(``c ^ (c >> 1)``). Bit maps are identity (``b``), pair swap (``b ^ 1``) or
reverse (``width - 1 - b``).

.. list-table::
   :header-rows: 1

   * - Inst
     - Depth x width
     - Banks
     - Rows
     - Col mux
     - aw
     - Read lat
     - ECC
     - Byte write
     - Spare rows
     - Spare cols
     - Weight
     - Col map
     - Bit map
   * - 0
     - 4096 x 32
     - 1
     - 1024
     - 4
     - 12
     - 1
     - no
     - no
     - 2
     - 1
     - 8
     - gray
     - identity
   * - 1
     - 2048 x 64
     - 1
     - 256
     - 8
     - 11
     - 2
     - no
     - no
     - 4
     - 2
     - 12
     - identity
     - pair swap
   * - 2
     - 1024 x 16
     - 1
     - 256
     - 4
     - 10
     - 3
     - no
     - no
     - 1
     - 0
     - 3
     - gray
     - reverse
   * - 3
     - 512 x 8
     - 1
     - 64
     - 8
     - 9
     - 1
     - no
     - no
     - 0
     - 2
     - 1
     - identity
     - identity
   * - 4
     - 640 x 64
     - 1
     - 160
     - 4
     - 10
     - 2
     - yes
     - no
     - 2
     - 2
     - 10
     - identity
     - identity
   * - 5
     - 1536 x 144
     - 1
     - 384
     - 4
     - 11
     - 3
     - no
     - no
     - 4
     - 2
     - 24
     - gray
     - pair swap
   * - 6
     - 256 x 40
     - 2
     - 32
     - 4
     - 8
     - 2
     - no
     - yes
     - 1
     - 1
     - 4
     - identity
     - identity
   * - 7
     - 8192 x 20
     - 2
     - 512
     - 8
     - 13
     - 1
     - no
     - no
     - 3
     - 0
     - 5
     - gray
     - identity

Ports
=====

``N`` is ``cmb_cfg_pkg::NUM_INST`` and ``R`` is ``cmb_cfg_pkg::NUM_ROM``.
Per-instance buses are packed arrays ``[N-1:0][W-1:0]``. Widths come from
``cmb_pkg`` (``ADDR_W_MAX`` 16, ``DATA_W_MAX`` 144, ``REPAIR_W`` 94,
``FUSE_ADDR_W`` 8, ``FUSE_WORD_W`` 39, ``FUSE_BIT_W`` 6). "Core reset" means
``i_rst_n`` or ``i_por_n`` low, or either not yet released by its
synchronizer.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - In reset
     - Description
   * - ``i_clk``
     - in
     - 1
     -
     -
     - Core clock, 450 MHz. Also PCLK of the APB slave.
   * - ``i_rst_n``
     - in
     - 1
     - ``i_clk``
     -
     - Core reset, active low.
   * - ``i_por_n``
     - in
     - 1
     - ``i_clk``
     -
     - Power-on reset, active low.
   * - ``i_tck``
     - in
     - 1
     -
     -
     - TAP clock, up to 50 MHz.
   * - ``i_tms``, ``i_tdi``
     - in
     - 1
     - ``i_tck`` rising
     -
     - TAP mode select and data in.
   * - ``i_trst_n``
     - in
     - 1
     - asynchronous
     -
     - TAP reset, active low.
   * - ``o_tdo``
     - out
     - 1
     - ``i_tck`` falling
     - 0
     - TAP data out, meaningful while ``o_tdo_en`` is high.
   * - ``o_tdo_en``
     - out
     - 1
     - ``i_tck`` falling
     - 0
     - High in Shift-IR and Shift-DR.
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - ``i_clk``
     - ignored
     - APB4 control.
   * - ``i_paddr``
     - in
     - 12
     - ``i_clk``
     - ignored
     - Byte address. Bits 11:2 are the word address, bits 1:0 are ignored.
   * - ``i_pwdata``
     - in
     - 32
     - ``i_clk``
     - ignored
     - Write data.
   * - ``i_pstrb``
     - in
     - 4
     - ``i_clk``
     - ignored
     - Must be 0xF on writes.
   * - ``i_pprot``
     - in
     - 3
     - ``i_clk``
     - ignored
     - Ignored.
   * - ``o_prdata``
     - out
     - 32
     - ``i_clk``
     - 0
     - Read data, valid with ``o_pready``.
   * - ``o_pready``
     - out
     - 1
     - ``i_clk``
     - 0 (1 without ``HAS_APB``)
     - Transfer complete.
   * - ``o_pslverr``
     - out
     - 1
     - ``i_clk``
     - 0
     - Transfer refused, valid with ``o_pready``.
   * - ``o_irq``
     - out
     - 1
     - ``i_clk``
     - 0
     - Level interrupt, ``|(IRQ_STATUS & IRQ_EN)``.
   * - ``o_busy``, ``o_done``, ``o_fail``
     - out
     - 1
     - ``i_clk``
     - 0
     - Copies of ``STATUS.busy``, ``STATUS.done`` and ``STATUS.fail``.
   * - ``o_repair_valid``
     - out
     - 1
     - ``i_clk``
     - 0 in power-on reset, kept through ``i_rst_n``
     - Applied repair is final and functional traffic may start.
   * - ``o_fuse_addr``
     - out
     - 8
     - ``i_clk``
     - 0
     - Fuse word address.
   * - ``o_fuse_sense``
     - out
     - 1
     - ``i_clk``
     - 0
     - Fuse read strobe.
   * - ``i_fuse_rdata``
     - in
     - 39
     - ``i_clk``
     -
     - Fuse word, data in 31:0 and check bits in 38:32.
   * - ``o_fuse_pgm``
     - out
     - 1
     - ``i_clk``
     - 0
     - Fuse program pulse.
   * - ``o_fuse_bit``
     - out
     - 6
     - ``i_clk``
     - 0
     - Bit to program, 0 to 38.
   * - ``o_mem_ce``, ``o_mem_we``
     - out
     - N
     - ``i_clk``
     - functional
     - Memory chip enable and write enable.
   * - ``o_mem_addr``
     - out
     - N x 16
     - ``i_clk``
     - functional
     - Memory address.
   * - ``o_mem_wdata``, ``o_mem_wmask``
     - out
     - N x 144
     - ``i_clk``
     - functional
     - Write data and bit write enables (1 = write the bit).
   * - ``o_mem_ecc_bypass``
     - out
     - N
     - ``i_clk``
     - 0
     - ECC bypass, equal to ``o_test_mode`` on ECC instances, else 0. It
       stays 0 in a transparent run.
   * - ``i_mem_rdata``
     - in
     - N x 144
     - ``i_clk``
     -
     - Memory read data.
   * - ``o_mem_repair``
     - out
     - N x 94
     - ``i_clk``
     - 0 in power-on reset, kept through ``i_rst_n``
     - Applied soft repair, ``repair_word_t``.
   * - ``o_test_mode``
     - out
     - N
     - ``i_clk``
     - 0
     - Instance under test, functional port ignored.
   * - ``i_fn_ce``, ``i_fn_we``
     - in
     - N
     - ``i_clk``
     -
     - Functional requests.
   * - ``i_fn_addr``
     - in
     - N x 16
     - ``i_clk``
     -
     - Functional address.
   * - ``i_fn_wdata``, ``i_fn_wmask``
     - in
     - N x 144
     - ``i_clk``
     -
     - Functional write data and bit enables.
   * - ``o_fn_rdata``
     - out
     - N x 144
     - ``i_clk``
     - ``i_mem_rdata``
     - Always equal to ``i_mem_rdata``.
   * - ``o_rom_ce``
     - out
     - R
     - ``i_clk``
     - functional
     - ROM chip enable.
   * - ``o_rom_addr``
     - out
     - R x 16
     - ``i_clk``
     - functional
     - ROM word address.
   * - ``i_rom_rdata``
     - in
     - R x 144
     - ``i_clk``
     -
     - ROM data.
   * - ``o_rom_test_mode``
     - out
     - R
     - ``i_clk``
     - 0
     - ROM under test, functional ROM port ignored.
   * - ``i_fn_rom_ce``
     - in
     - R
     - ``i_clk``
     -
     - Functional ROM request.
   * - ``i_fn_rom_addr``
     - in
     - R x 16
     - ``i_clk``
     -
     - Functional ROM address.
   * - ``o_fn_rom_rdata``
     - out
     - R x 144
     - ``i_clk``
     - ``i_rom_rdata``
     - Always equal to ``i_rom_rdata``.

"Functional" means that the test/functional mux is in its reset position, so
the output equals the matching functional input (``o_mem_ce = i_fn_ce`` and so
on), except that the bits above an instance's address and data width are 0 as
given under "Memory port packing". Only the mux and that mask are in series on
the functional path.

Parameters of ``cmb_top`` are ``HAS_REPAIR``, ``HAS_DIAG``, ``HAS_ROM``,
``HAS_APB``, ``HAS_TRANSPARENT`` and ``IDCODE`` (default 0x0C3B5001).

Memory port packing
-------------------

* ``o_mem_addr[i]`` is ``{bank, row, col}`` packed with the instance's own field
  widths, right aligned, with the upper bits 0.
* Data bits at or above the instance width are 0 on ``o_mem_wdata`` and
  ``o_mem_wmask`` and are ignored on ``i_mem_rdata``.
* In test mode ``o_mem_wmask`` is all ones within the width, except on byte
  write instances, where the bits of byte ``j`` follow ``BYTE_MASK[j]``.
  ``o_mem_wdata`` and ``o_mem_wmask`` are only meaningful while
  ``o_mem_we`` is high.
* A read presented (``o_mem_ce`` high, ``o_mem_we`` low) in cycle ``c``
  returns ``i_mem_rdata`` in cycle ``c + read_lat``. A write takes effect at
  the end of the cycle that presents it.
* With the ECC bypass off, an ECC instance corrects single-bit errors itself.
  In test mode the bypass is on, so the compare sees raw cells.
* ROM ports work the same way with a plain word address and the ROM's own
  read latency. The functional ROM address passes through whole.

Clocks and resets
=================

The core clock runs all units except the TAP controller, its registers and
the TCK side of the register bridge. The bridge is the only clock crossing.
The APB slave, memories, ROMs and the fuse macro run on ``i_clk``.

All resets are active low. ``i_rst_n`` and ``i_por_n`` act at the first
``i_clk`` rising edge at which they are low and are released through a
two-stage reset synchronizer, so logic leaves reset two ``i_clk`` cycles after
the pin rises. A pulse on either of them must cover at least two rising edges
of ``i_clk``.

``i_trst_n`` acts without TCK, as IEEE 1149.1 requires of TRST, and is the one
asynchronous reset of the block. Its assertion clears the registers in the
table below at once, whether TCK runs or not. The controller, the instruction
register and the TDO stage are released directly by the pin, because
Test-Logic-Reset holds under TMS = 1 and the controller must follow TMS from
the first rising TCK edge after the release. The bridge handshake state is
released through a reset synchronizer in the TCK domain, so it leaves reset in
step with TCK. The controller reaches Capture-DR no earlier than the third
rising edge after the release, so that release never meets a scan.
Test-Logic-Reset resets the same bridge state and the data register shift
stage synchronously, at every rising TCK edge in that state.

.. list-table:: TCK registers and ``i_trst_n``
   :header-rows: 1

   * - Registers
     - Asserted
     - Released
   * - TAP controller state, instruction register, TDO stage
     - At once by the pin
     - At once by the pin
   * - Bridge handshake state (pending flag, request level, stored response)
     - At once by the pin
     - At the second rising TCK edge after the pin rises
   * - Data register shift stage
     - At the first rising TCK edge in Test-Logic-Reset
     - Once the controller leaves Test-Logic-Reset
   * - Held bridge command, bridge synchronizers
     - Never
     - Not applicable

The held command keeps no reset because the core may still be latching a
request that ``i_trst_n`` has just taken down, and a cleared command would
then be performed as a write that was never sent. The four bridge
synchronizers (request into the core, and acknowledge, ``i_rst_n`` and
``i_por_n`` into TCK) have no reset either, so that a side leaving reset sees
the true level of the other side. The TCK side combines the two reset pins
only after their synchronizers. The synchronizers become known two clocks
after power-up with their clock running.

``i_trst_n`` must be low at power-up, for any length of time and with or
without TCK. It holds the request level low on its own, so the core resets can
end before, with or after it, and TCK can stand still through all of them. A
release of ``i_trst_n`` must meet the setup time of TMS before a rising TCK
edge at which TMS is 0. A release near an edge with TMS = 1 is harmless.

.. list-table:: What each reset does alone
   :header-rows: 1

   * - Reset
     - Clears
     - Keeps
     - Ports while low
   * - ``i_rst_n``
     - Core units return to idle. Any run, chain operation or fuse
       operation is aborted, the chain segments are cleared, and registers
       return to their reset values.
     - Applied repair, ``o_repair_valid``, the load-pending flag, the result
       of the last fuse load, microcode store contents, the TAP and its
       instruction.
     - ``o_pready`` low. The bridge answers every TAP access with
       ``core_reset`` and performs nothing. Memory and ROM ports are
       functional. Fuse outputs are 0.
   * - ``i_por_n``
     - Everything ``i_rst_n`` clears, plus the applied repair of all
       wrappers, ``o_repair_valid`` and the fuse load result. It sets the
       load-pending flag.
     - Microcode store contents, the TAP.
     - As for ``i_rst_n``, and ``o_mem_repair`` is 0.
   * - ``i_trst_n``
     - TAP controller to Test-Logic-Reset and IR to IDCODE at once, without
       TCK. The TCK side of the bridge drops its request and its stored
       response at once and keeps the held command.
     - Everything in the core domain. A running test continues.
     - ``o_tdo_en`` low.

No port accepts a transfer while the logic behind it is in reset. APB holds
``o_pready`` low, the bridge refuses TAP requests with ``core_reset``, the
fuse controller drives no sense or program pulse, and the TAP ignores TCK while
``i_trst_n`` is low. The functional memory path does not depend on any reset
of this block.

The microcode store is a RAM with no reset. Its contents are unknown after
power-up, so a program must be loaded before the first run with
``MODE.src`` = microcode.

Register access
===============

One register file serves both hosts. Access is pipelined across the units
that own registers: the register file itself, the collector (fail log), the
repair controller (analysis and chain), the fuse controller, the ROM
controller and, for ``FAIL_COUNT`` and the transparent run words, the
wrappers. Each owner takes the access
into a register, judges and performs it in the next cycle and answers from a
register, so every owner sees an access at the same fixed latency.

One access is in flight at a time. An access served in cycle s runs as
follows, where R = 3 + 2 x ``FABRIC_LAT`` (5 in builds of up to 8 instances,
7 in builds of up to 64):

.. list-table:: Access served in cycle s
   :header-rows: 1

   * - Cycle
     - Step
   * - s
     - Served: the arbiter picks the access.
   * - s + 1
     - The request leaves the register file for every owner, and a
       ``FAIL_COUNT`` or wrapper word access leaves for the wrappers.
   * - s + 2
     - Performed: every owner judges the access against its state in this
       cycle. A read returns the value the register holds in this cycle,
       with two exceptions. ``FAIL_COUNT`` and the words of
       `Register words`_ return the value of cycle s + 1 + ``FABRIC_LAT``. State that the register file copies from
       other units returns its value of cycle s + 1, which covers
       ``STATUS.stopped``, ``STATUS.overweight``, ``STATUS.ra_valid``,
       ``STATUS.fuse_busy``, ``STATUS.repair_valid``, ``PC``, ``STEPS`` and
       ``OVERWEIGHT``. START and RESUME are judged against the same copies
       and against the chain's busy state of cycle s + 1. The fuse
       controller likewise judges a ``FUSE_CMD`` against
       ``RA_STATUS.valid``, the chain's busy state and the verdicts of cycle
       s + 1. A START or ``FUSE_CMD`` performed in the cycle in which the
       fuse controller or the chain falls idle, or ``RA_STATUS.valid``
       rises, is therefore judged as in the cycle before.
   * - s + 3
     - A write is accepted: its effect is seen from this cycle. Every cycle
       count in this document that starts from an accepted write counts
       from this cycle.
   * - s + R
     - The response reaches the host (for APB the cycle in which
       ``o_pready`` is high).

The next access is served no earlier than cycle s + R, so the effects of a
write, including the busy state of a run, a chain command or a fuse command,
are seen by every owner before the next access is performed. Two commands
from the two hosts therefore interlock in the order in which they are
served. When the TAP bridge and APB both wait for service, the one that was
not served last goes first and the other follows R cycles later (after reset
the TAP goes first), so neither can starve. A host request waits at most R
cycles for service.

An access either completes or is refused with an error. A refused write
changes nothing. An access is refused when:

* its address is unmapped, or belongs to an option that is off
* it writes a read-only register
* it is a run-changing write while a run is busy (``MODE``, ``INST_SEL``,
  ``TOGGLE_BUDGET``, ``STEP_BUDGET``, ``UCODE_ADDR``, ``UCODE_LO``,
  ``UCODE_HI``, ``BYTE_MASK``, ``ROM_SEL``, ``MISR_POLY``, ``ROM_EXP``,
  ``CTRL.START``)
* it writes ``CTRL.RESUME`` while the run is not stopped
* it writes ``CTRL`` with more than one of bits 2:0 set, or ``CHAIN_CTRL``
  or ``FUSE_CMD`` with more than one of bits 3:0 set (the other bits of these
  registers are ignored)
* it is a command that the sections below list as refused in the current
  state

Reads of mapped addresses never fail. Write-only registers read 0. Reserved
bits read 0 and ignore writes. ``CTRL.ABORT`` while idle does nothing and is
not an error.

APB slave
---------

The slave follows APB4. ``i_paddr[11:2]`` is the word address. ``o_prdata``
is valid in the cycle in which ``o_pready`` is high and is 0 for writes and
refused reads. The register file serves a transfer at the earliest in the
first cycle of its access phase, and ``o_pready`` is high R cycles after it
is served (see `Register access`_), so a write is seen from R - 3 cycles
before ``o_pready`` is high. ``o_pslverr`` is high for a refused access and
for a write with ``i_pstrb`` other than 0xF (nothing is written). A transfer
has R wait states when no TAP access is in flight or waiting, and at most 2R
while the core is out of reset, because the arbiter makes it wait for one TAP
access at most. A write with a bad strobe is never served and completes with
one wait state.

No master is granted while the core is in reset, and ``o_pready`` stays low.
A transfer whose access phase is already open when ``i_rst_n`` falls completes
after the reset with ``o_pslverr`` high. It is performed at most once, and
only if the reset falls after the cycle in which it is performed (s + 2), so
software reads the register again to learn whether a write took effect. A transfer
whose access phase opens inside the reset, including the two cycles in which
the reset synchronizer still holds the core, waits and is performed normally
once the core is out of reset. ``i_por_n`` clears the slave's record of which
case applies, so a transfer open when ``i_por_n`` falls is treated as one that
opens inside the reset. The record ends with the access phase that met the
reset, also inside the reset, so a transfer set up inside a reset is performed
even where the master dropped the earlier one or a second reset began in the
cycle after its PSLVERR.

TAP
---

The TAP has a 4-bit instruction register that captures 0b0101. Test-Logic-Reset
selects IDCODE. ``o_tdo`` and ``o_tdo_en`` change on the falling edge of TCK.
Data registers shift least significant bit first. There is no boundary scan
register.

.. list-table::
   :header-rows: 1

   * - IR
     - Instruction
     - DR length
     - Capture
     - Update
   * - 0x1
     - IDCODE
     - 32
     - ``IDCODE`` parameter, default 0x0C3B5001
     - nothing
   * - 0x8
     - REGACC
     - 44
     - Response of the last request
     - Command, see below
   * - 0xF and all other codes
     - BYPASS
     - 1
     - 0
     - nothing

REGACC command, shifted in:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 43
     - ``valid``
     - 1 launches a request, 0 is a status poll that launches nothing
   * - 42
     - ``write``
     - 1 write, 0 read
   * - 41:32
     - ``addr``
     - Word address
   * - 31:0
     - ``wdata``
     - Write data

REGACC response, loaded at Capture-DR and shifted out while the next command
shifts in:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 43:37
     - reserved
     - 0
   * - 36
     - ``pending``
     - A launched request has not finished its handshake
   * - 35
     - ``met_reset``
     - The last request met a reset and was performed at most once
   * - 34
     - ``core_reset``
     - The core is in reset now, or the last request was refused because it
       was
   * - 33
     - ``error``
     - The last request was refused, unmapped or met a reset
   * - 32
     - ``done``
     - The fields below describe the last request
   * - 31:0
     - ``rdata``
     - Read data, 0 for writes and refused requests

Update-IR and Update-DR take effect at the rising TCK edge that leaves the
Update state. An Update-DR with ``valid`` = 1 launches the request unless one
is waiting for its response. Such a command is dropped, and the next capture
shows ``pending`` = 1. A command taken while the acknowledge of the previous
request is still high is held and launched once the acknowledge falls. The
request rises one TCK after the command is stored, so the command is stable a
full TCK before the core samples it. While ``done`` = 0 the ``error`` and
``rdata`` fields are 0. If the synchronized core reset is active at
Update-DR, nothing is launched and the response is ``done`` = 1,
``core_reset`` = 1, ``error`` = 1, ``rdata`` = 0.

The TCK side sees ``i_rst_n`` and ``i_por_n`` through two-stage synchronizers
of their own, so it acts on the pin levels of two rising TCK edges earlier. A
capture shows ``core_reset`` = 1 when either pin was low at the rising edge
that entered Select-DR-Scan, and a command is refused when either pin was low
at the rising edge that entered Update-DR. A pin that changes within one TCK
period of that edge can be seen either way. Because a TCK period is at least
nine ``i_clk`` periods, a capture with ``core_reset`` = 0 never comes while
the core reset synchronizer still holds the core. While the core is in reset,
``core_reset`` is added to the stored response and nothing else changes, so
the first capture after the reset shows the stored response as it was before.

Host timing rules
~~~~~~~~~~~~~~~~~

* After the Update-DR that launches a request, the host spends at least 8 TCK
  cycles in Run-Test/Idle, or in other states, before the Capture-DR that
  reads its response. This holds for any TCK period of at least nine
  ``i_clk`` periods. The request rises at the first TCK edge after Update-DR,
  and the acknowledge rises at most 5 + 2R ``i_clk`` cycles later (one to the
  first core edge, three through the synchronizer into the request state, R
  waiting for an APB access, R for the access itself and one for the
  acknowledge register). For R = 7 that is less than three TCK periods. The
  TCK side needs at most four more edges to store the response, so 6 TCK in
  Run-Test/Idle are enough and 8 leave a margin.
* A capture that comes too early shows ``pending`` = 1 and ``done`` = 0. The
  host then polls with ``valid`` = 0 until ``done`` = 1.
* A host that starts a run polls ``STATUS`` until ``busy`` = 0. While
  ``core_reset`` = 1 no request can be performed.

Bridge handshake
~~~~~~~~~~~~~~~~

The bridge uses a four-phase handshake. The TCK side owns a request level and
holds the command stable while it is high. The core side owns an acknowledge
level. Both levels reset to 0.

1. The TCK side raises the request.
2. The core side sees request high and acknowledge low, performs the access
   once through the register file, latches the result, which the register
   file returns R cycles after it serves the access, and raises acknowledge.
3. The TCK side sees acknowledge high, stores the response (``done`` = 1) and
   drops the request.
4. The core side sees request low and drops acknowledge. The TCK side is idle
   again once it sees acknowledge low, and only then clears ``pending``.

The cases where a reset meets the handshake are in `Resets in mid-operation`_.

Register map
============

Word addresses are given. The APB byte address is four times the word address.
Names match ``cmb_pkg`` and ``include/cmb_regs.h``. Entries of an array that
lie past the build's instance or ROM count read 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x434D4210
     - [31:8] "CMB", [7:4] major and [3:0] minor version (1.0)
   * - 0x001
     - ``BUILD``
     - RO
     - build
     - [5:0] ``NUM_INST``, [10:8] ``NUM_ROM``, [16] ``HAS_REPAIR``,
       [17] ``HAS_DIAG``, [18] ``HAS_ROM``, [19] ``HAS_APB``,
       [20] ``HAS_TRANSPARENT``. Default build 0x001F0108.
   * - 0x002
     - ``CTRL``
     - WO
     - 0
     - [0] START, [1] ABORT, [2] RESUME. Write 1 to act.
   * - 0x003
     - ``MODE``
     - RW
     - 0
     - See field table
   * - 0x004
     - ``STATUS``
     - RO
     - 0x1, bit 19 as ``o_repair_valid``
     - See field table
   * - 0x005
     - ``INST_SEL``
     - RW
     - all instances
     - Bit i selects SRAM instance i. Bits at or above ``NUM_INST`` read 0.
   * - 0x006
     - ``TOGGLE_BUDGET``
     - RW
     - 0xFFFF
     - [15:0] toggle budget of a group
   * - 0x007
     - ``STEP_BUDGET``
     - RW
     - 0x00100000
     - Instructions a group may execute
   * - 0x008
     - ``RUN_CYCLES``
     - RO
     - 0
     - Cycles from START accepted to done, saturating
   * - 0x009
     - ``INST_FAIL``
     - RO
     - 0
     - Bit i: instance i had a failing compare in the last run
   * - 0x00A
     - ``UCODE_ADDR``
     - RW
     - 0
     - [5:0] store address of the next instruction write
   * - 0x00B
     - ``UCODE_LO``
     - RW
     - 0
     - Instruction bits 31:0, holding register
   * - 0x00C
     - ``UCODE_HI``
     - RW
     - 0
     - [15:0] instruction bits 47:32. A write stores ``{HI, LO}`` at
       ``UCODE_ADDR`` and increments ``UCODE_ADDR`` (63 wraps to 0).
   * - 0x00D
     - ``IRQ_EN``
     - RW
     - 0
     - [3:0] interrupt enables
   * - 0x00E
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [0] done, [1] error, [2] stopped, [3] fuse
   * - 0x00F
     - ``GROUP``
     - RO
     - 0
     - Mask of the group running now, or of the last group
   * - 0x010
     - ``PC``
     - RO
     - 0
     - [5:0] entry of the instruction being executed (the ROM entry in a
       built-in run), [10:8] loop stack depth (0 to 4). After a run both
       keep the values with which it ended (the END entry, or the entry at
       which an ABORT or an error stopped it, which reads 0 after a program
       counter range error) until the next START clears them. An END that
       leaves frames on the stack keeps their depth in [10:8].
   * - 0x011
     - ``STEPS``
     - RO
     - 0
     - Instructions executed in the last run, all groups, saturating
   * - 0x012
     - ``OVERWEIGHT``
     - RO
     - 0
     - Bit i: instance i is selected and its weight alone exceeds the budget
   * - 0x013
     - ``BYTE_MASK``
     - RW
     - 0x3FFFF
     - [17:0] byte j takes part in writes (byte write instances) and in
       compares (all instances)
   * - 0x014
     - ``START_ERR``
     - RO
     - 0
     - [3:0] code of the last START refused for its ``MODE`` (see
       `START and its refusals`_), 0 after an accepted START
   * - 0x020 + i
     - ``FAIL_COUNT[i]``
     - RO
     - 0
     - [15:0] failing read compares of instance i in the last run, saturating
   * - 0x040
     - ``LOG_COUNT``
     - RO
     - 0
     - [4:0] records held in the log, 0 to 16
   * - 0x041
     - ``LOG_OVERFLOW``
     - RO
     - 0
     - [15:0] fails counted but not logged, saturating
   * - 0x042
     - ``LOG_TOTAL``
     - RO
     - 0
     - [31:0] records logged in the current pass (since START, or since
       the retest pass began), including those released by RESUME,
       saturating
   * - 0x060
     - ``RA_STATUS``
     - RO
     - 0
     - [0] valid, [1] searching, [2] the last run was a repair-and-retest run
   * - 0x061
     - ``RA_VERDICT_LO``
     - RO
     - 0xFFFFFFFF
     - Verdict of instance i (i < 16) in bits 2i+1:2i, test pass
   * - 0x062
     - ``RA_VERDICT_HI``
     - RO
     - 0xFFFFFFFF
     - Same for instances 16 to 31
   * - 0x063
     - ``RETEST_VERDICT_LO``
     - RO
     - 0xFFFFFFFF
     - Verdicts of the retest pass, instances 0 to 15
   * - 0x064
     - ``RETEST_VERDICT_HI``
     - RO
     - 0xFFFFFFFF
     - Same for instances 16 to 31
   * - 0x070
     - ``CHAIN_CTRL``
     - WO
     - 0
     - [0] CAPTURE, [1] SHIFT, [2] UPDATE, [3] REPLACE
   * - 0x071
     - ``CHAIN_STATUS``
     - RO
     - 0
     - [0] busy, [1] window holds a segment, [2] captured and not yet
       updated, [3] chain content valid
   * - 0x072
     - ``CHAIN_INST``
     - RW
     - 0
     - [4:0] instance that SHIFT and REPLACE address
   * - 0x074 to 0x076
     - ``CHAIN_WORD0`` to ``CHAIN_WORD2``
     - RW
     - 0
     - Window of one segment, expanded to ``repair_word_t`` bits 31:0,
       63:32 and 93:64
   * - 0x0C0
     - ``FUSE_CMD``
     - WO
     - 0
     - [0] LOAD, [1] PROGRAM, [2] RECOVER, [3] READ
   * - 0x0C1
     - ``FUSE_STATUS``
     - RO
     - see text
     - See field table
   * - 0x0C2
     - ``FUSE_RETRY``
     - RW
     - 0x0303
     - [3:0] extra load attempts, [11:8] extra pulses per bit when programming
   * - 0x0C3
     - ``FUSE_SENSE``
     - RW
     - 8
     - [7:0] sense strobe length in cycles (0 acts as 1)
   * - 0x0C4
     - ``FUSE_PULSE``
     - RW
     - 450
     - [15:0] program pulse length in cycles (0 acts as 1)
   * - 0x0C5
     - ``FUSE_ADDR``
     - RW
     - 0
     - [7:0] word that READ reads
   * - 0x0C6
     - ``FUSE_RDATA``
     - RO
     - 0
     - Raw data bits of the word read by READ
   * - 0x0C7
     - ``FUSE_RCHECK``
     - RO
     - 0
     - [6:0] raw check bits, [8] one bit corrected, [9] uncorrectable,
       [10] blank, [11] void
   * - 0x0C8
     - ``FUSE_IMAGE``
     - RO
     - 0
     - [8:0] image end, [23:16] segments applied, [31:24] records applied,
       both saturating, from the last scan
   * - 0x0E0
     - ``ROM_STATUS``
     - RO
     - 0
     - [3:0] ROM r swept in the last ROM run, [11:8] ROM r signature differs
       from its expected value
   * - 0x0E1
     - ``MISR_POLY``
     - RW
     - 0x04C11DB7
     - MISR feedback constant
   * - 0x0E2
     - ``ROM_SEL``
     - RW
     - all ROMs
     - [3:0] ROMs that a ROM run sweeps
   * - 0x0E8 + r
     - ``ROM_SIG[r]``
     - RO
     - 0
     - Signature of ROM r from the last ROM run
   * - 0x0EC + r
     - ``ROM_EXP[r]``
     - RW
     - 0
     - Expected signature of ROM r
   * - 0x100 + 8r + w
     - ``LOG_REC[r][w]``
     - RO
     - 0
     - Word w of log record r, see `Fail log`_
   * - 0x200 + 16i + w
     - ``SIG_PRED``, ``SIG_TEST``, ``TSTATE``
     - see text
     - see text
     - Signatures and content-lost bit of instance i, see `Register words`_

All other addresses are unmapped.

``MODE`` fields:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``src``
     - 0 built-in set, 1 one built-in algorithm, 2 microcode store, 3 ROM test
   * - 4:2
     - ``alg``
     - Built-in algorithm for ``src`` = 1: 0 March C-, 1 March RAW,
       2 checkerboard, 3 address decoder, 4 transparent March C-,
       5 to 7 reserved
   * - 11
     - ``stop_en``
     - Stop mode. 0 selects count mode.
   * - 15:12
     - ``stop_n``
     - Stop once the log holds ``stop_n + 1`` records
   * - 16
     - ``retest``
     - Repair and retest
   * - 17
     - ``transparent``
     - Transparent run, see `Transparent runs`_

``STATUS`` fields. ``done``, ``fail``, ``error``, ``err_code`` and ``aborted``
hold their value until the next START is accepted.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``core_ready``
     - Always 1 when the register can be read
   * - 1
     - ``busy``
     - A run is in progress, from START accepted to done
   * - 2
     - ``done``
     - The last run has finished
   * - 3
     - ``fail``
     - The last run found a failing compare (``INST_FAIL`` not 0) or, for a
       ROM run, a signature mismatch
   * - 4
     - ``error``
     - The last run ended with an error
   * - 5
     - ``aborted``
     - The last run was aborted
   * - 6
     - ``stopped``
     - The run is stopped in stop mode and the hold window has drained
   * - 11:8
     - ``err_code``
     - Error code of the last run
   * - 16
     - ``overweight``
     - ``OVERWEIGHT`` is not 0
   * - 17
     - ``ra_valid``
     - Copy of ``RA_STATUS.valid``
   * - 18
     - ``fuse_busy``
     - Copy of ``FUSE_STATUS.busy``
   * - 19
     - ``repair_valid``
     - Copy of ``o_repair_valid``

Runs
====

Start and end
-------------

A START is accepted only while no run is busy and the fuse controller and
the repair chain are idle. In the cycle it is accepted, ``done``, ``fail``,
``error``, ``err_code`` and ``aborted`` clear, ``busy`` rises,
``RUN_CYCLES`` restarts at 0, ``INST_FAIL`` and ``START_ERR`` clear. With the repair option
the verdicts return to "not run" and ``RA_STATUS.valid`` clears. ``STEPS``,
the fail log with ``LOG_COUNT``, ``LOG_TOTAL`` and ``LOG_OVERFLOW``, the LFSR,
the loop stack and every ``FAIL_COUNT`` register clear within
1 + ``FABRIC_LAT`` cycles, before any later access is performed. Every result
register of the run is therefore cleared by the accepted START itself, also
when an ABORT follows at once, and results read after any run belong to that
run. A search still running from the previous run is dropped.

The scheduler splits the selected instances into groups (see `Scheduler`_),
and each group runs the whole program in turn. A group starts like a run
does, with the program counter at its entry point, an empty loop stack,
the LFSR at its seed and its own step count at 0. The run ends once the
results of the last group's last slot are back and the group has drained.
``done`` rises and ``busy`` falls in the cycle given in
`Slot pipeline and latencies`_, ``RUN_CYCLES`` stops, and ``fail`` is set if
``INST_FAIL`` is not 0.

``RUN_CYCLES`` is the number of cycles from the cycle in which START is
accepted to the cycle in which ``done`` rises. It keeps counting while a run
is stopped.

``o_test_mode[i]`` is high for each selected instance from the run's start
to its end. It rises within two cycles after START is accepted, before the
first memory access of the run, and falls within two cycles after ``done``
rises, after the last access. While it is high the functional port of that
instance is ignored. Unselected instances stay functional.

Performance
-----------

* Inside an element one slot is issued every cycle, with no idle slot between
  addresses.
* Between two elements there are at most two idle slots. Each BG_BEGIN,
  BG_END, REP_BEGIN, REP_END and PAUSE between them may add one more, and a
  PAUSE also issues its own ``cycles`` + 1 idle slots.
* March C- on a 4,096-word instance takes at most 10N + 64 cycles of
  ``RUN_CYCLES``. Four instances of different depths in one group take at
  most the deepest one's time plus 64 cycles.
* ``done`` does not wait for the repair search.

Scheduler
---------

Groups are formed greedily in instance order among the selected instances.
Starting from the lowest remaining instance, each remaining instance whose
weight is at most the budget minus the sum so far joins the group. An
instance whose weight alone exceeds the budget forms a group of its own when
it is the lowest remaining instance and is skipped by all other groups. This
repeats until no selected instance remains, and groups run in the order they
were formed. For example, with the default build, all instances selected and
a budget of 20, the groups are {0, 1}, {2, 3, 4, 6}, {5} and {7}, and
``OVERWEIGHT`` is 0x20.

The first group is formed while idle, within ``NUM_INST`` + 2 cycles after a
change of ``INST_SEL`` or ``TOGGLE_BUDGET``. A START accepted before that runs
with the new values, and the remaining formation time is added to
``RUN_CYCLES``. The next group is formed while the current one runs.
``OVERWEIGHT`` follows the same timing.

Microcode
=========

Instructions are 48 bits. The opcode is in bits 47:44 of all classes.
Reserved fields are ignored and should be written as 0.

.. list-table:: Opcodes
   :header-rows: 1

   * - Opcode
     - Instruction
   * - 0x0
     - END
   * - 0x1
     - ELEMENT
   * - 0x2
     - BG_BEGIN
   * - 0x3
     - BG_END
   * - 0x4
     - REP_BEGIN
   * - 0x5
     - REP_END
   * - 0x6
     - PAUSE
   * - 0x7 to 0xF
     - illegal

.. list-table:: ELEMENT
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 43
     - ``dir``
     - 0 up, 1 down
   * - 42
     - ``order``
     - 0 column fast, 1 row fast
   * - 41:40
     - ``mode``
     - 0 linear, 1 complement, 2 2^i, 3 illegal
   * - 39:36
     - ``pow_bit``
     - i of the 2^i mode
   * - 35:33
     - ``last_op``
     - Number of operations minus one
   * - 32:25
     - ``hammer``
     - Extra issues of each write operation
   * - 24
     - reserved
     -
   * - 23:0
     - ``ops``
     - Operation j in bits 3j+2:3j, ``kind`` in 3j+2:3j+1 and ``pol`` in 3j

.. list-table:: Operation kinds
   :header-rows: 1

   * - ``kind``
     - Operation
   * - 0
     - Write the background XOR ``pol``
   * - 1
     - Read and compare with the background XOR ``pol``
   * - 2
     - Read, result ignored
   * - 3
     - Idle slot, no access

.. list-table:: BG_BEGIN, BG_END, REP_BEGIN, REP_END, PAUSE, END
   :header-rows: 1

   * - Instruction
     - Bits
     - Field
   * - BG_BEGIN
     - 43:36
     - ``pat_mask``, bit p selects pattern p
   * - BG_BEGIN
     - 35:28
     - ``walk_last``, last walk index of the walking patterns
   * - REP_BEGIN
     - 43:28
     - ``count``, the body runs ``count`` + 1 times
   * - PAUSE
     - 31:0
     - ``cycles``, the pause lasts ``cycles`` + 1 slots
   * - BG_END, REP_END, END
     -
     - no fields

Semantics
---------

* **Program source.** ``MODE.src`` = 2 runs the store from entry 0. ``src`` =
  1 runs the built-in algorithm ``MODE.alg``. ``src`` = 0 runs March C-,
  March RAW, checkerboard and address decoder in that order. ``src`` = 3 is a
  ROM run (see `ROM test`_).
* **Steps.** Each executed instruction counts one step, so a loop body
  counts once per iteration. The instruction that would be number
  ``STEP_BUDGET`` + 1 of a group is not executed and ends the run with error
  5. ``STEPS`` is the sum over the run's groups.
* **ELEMENT.** The element length L is, for linear mode, the largest depth in
  the group, and otherwise 2 to the power of the largest ``aw`` in the group.
  For address index k = 0 to L - 1 and operation j = 0 to ``last_op`` one slot
  is issued, and a write is issued ``hammer`` + 1 times in a row. The last slot
  at an address index carries ``advance``. The first slot of the element
  carries ``first``. What each wrapper does with address index k is in
  `Address sequences`_.
* **BG_BEGIN** pushes a frame and iterates over each pattern p with
  ``pat_mask[p]`` = 1 in ascending order and, for walking ones and walking
  zeros, over walk index 0 to ``walk_last``. Other patterns take walk index 0
  only. An empty ``pat_mask`` is illegal.
* **BG_END** advances the LFSR one step. If iterations remain it jumps to the
  instruction after BG_BEGIN with the next pattern and walk index, and
  otherwise it pops the frame. The background then returns to the one outside
  the loop.
* Outside all background loops the background is solid with walk index 0 and
  the current LFSR word.
* **REP_BEGIN** pushes a frame. **REP_END** jumps back to the instruction after
  REP_BEGIN while iterations remain and pops the frame otherwise.
* The loop stack holds four frames shared by both loop kinds.
* **PAUSE** issues ``cycles`` + 1 idle slots, a retention pause of up to 2^32
  cycles.
* **END** ends the group's program. In the built-in set it continues with the
  next algorithm, and after the last one the group ends. Frames left on the
  stack are discarded without error.
* The LFSR is 32 bits wide, seeded with 0xACE12468 and stepped by
  ``lfsr = (lfsr << 1) ^ (lfsr[31] ? 0x00400007 : 0)``. It changes only at
  BG_END, so all addresses of one iteration see the same word.
* The tag iteration counts iterations of the innermost background loop from 0,
  modulo 256, and is 0 outside any background loop.

Built-in algorithms
-------------------

March notation follows "Microprogrammed RAM BIST", section 3.2. The
algorithm ROM holds one program of 55 entries. The tag program counter of
a built-in run is the ROM entry. ⇑ is up, ⇓ is down and ⇕ is implemented
as up. Elements are linear and column fast unless stated.

.. list-table::
   :header-rows: 1

   * - Algorithm
     - Entries
     - Elements
     - Slots per address
   * - March C-
     - 0 to 6
     - ⇕(w0) ⇑(r0,w1) ⇑(r1,w0) ⇓(r0,w1) ⇓(r1,w0) ⇕(r0), END
     - 10
   * - March RAW
     - 7 to 13
     - ⇕(w0) ⇑(r0,w0,r0,r0,w1,r1) ⇑(r1,w1,r1,r1,w0,r0)
       ⇓(r0,w0,r0,r0,w1,r1) ⇓(r1,w1,r1,r1,w0,r0) ⇕(r0), END
     - 26
   * - Checkerboard
     - 14 to 20
     - BG_BEGIN(checkerboard) ⇑(w0) ⇑(r0) ⇑(w1) ⇑(r1) BG_END, END
     - 4
   * - Address decoder
     - 21 to 54
     - ⇑(w0), then for i = 0 to 15 ⇑2^i(r0,w1) and ⇓2^i(r1,w0), END
     - 1, then 64 over 2^aw indices
   * - Transparent March C-
     - 1 to 6
     - ⇑(r c, w ~c) ⇑(r ~c, w c) ⇓(r c, w ~c) ⇓(r ~c, w c) ⇕(r c), END,
       see `Transparent runs`_
     - 5 in the prediction pass, 9 + 4G in the test pass

The entries in hex:

.. list-table::
   :header-rows: 1

   * - Entry
     - Word
     - Entry
     - Word
   * - 0
     - 0x100000000000
     - 7
     - 0x100000000000
   * - 1
     - 0x10020000000A
     - 8
     - 0x100A00019482
   * - 2
     - 0x100200000003
     - 9
     - 0x100A000106CB
   * - 3
     - 0x18020000000A
     - 10
     - 0x180A00019482
   * - 4
     - 0x180200000003
     - 11
     - 0x180A000106CB
   * - 5
     - 0x100000000002
     - 12
     - 0x100000000002
   * - 6
     - 0x000000000000
     - 13
     - 0x000000000000
   * - 14
     - 0x202000000000
     - 21
     - 0x100000000000
   * - 15
     - 0x100000000000
     - 22 + 2i
     - 0x12i20000000A, i as one hex digit
   * - 16
     - 0x100000000002
     - 23 + 2i
     - 0x1Ai200000003
   * - 17
     - 0x100000000001
     - 54
     - 0x000000000000
   * - 18
     - 0x100000000003
     -
     -
   * - 19
     - 0x300000000000
     -
     -
   * - 20
     - 0x000000000000
     -
     -

Address sequences
-----------------

Each wrapper walks its own address space with its own field widths:
``bank_w`` = clog2(banks) (0 for one bank), ``row_w`` = clog2(rows) (0 for one
row), ``col_w`` = clog2(column mux), and ``aw`` = ``bank_w + row_w + col_w``.
The wrapper's own length n is its depth in linear mode and 2^aw in the other
modes. The sequence index s runs from 0 to n - 1 going up and from n - 1 to 0
going down, and the wrapper's k-th address index is the k-th element of that
list. For k >= n the slots are idle for this wrapper (no access, no compare).

* **Linear, column fast:** col = s mod colmux, row = (s / colmux) mod rows,
  bank = s / (colmux * rows). Counters cascade, so no divide is needed.
* **Linear, row fast:** row fastest, then column, then bank.
* **Complement:** a packed index p of aw bits, ``{bank, row, col}`` for column
  fast and ``{bank, col, row}`` for row fast. p(s) is s/2 for even s and the
  aw-bit complement of s/2 for odd s. Going down gives the same list reversed.
* **2^i:** p(s) is s rotated left by i within aw bits. If i >= aw the rotation
  is 0.
* In complement and 2^i modes p is unpacked into fields, and a row value of at
  least ``rows`` makes the slot idle. In all modes each in-range address is
  visited once per element.

Example for an instance of 3 rows and column mux 2 (aw = 3) in a group whose
element length is 8. ``rRcC`` is row R, column C, and ``-`` is an idle slot.

.. list-table::
   :header-rows: 1

   * - Mode
     - k = 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - linear, column fast, up
     - r0c0
     - r0c1
     - r1c0
     - r1c1
     - r2c0
     - r2c1
     - \-
     - \-
   * - linear, column fast, down
     - r2c1
     - r2c0
     - r1c1
     - r1c0
     - r0c1
     - r0c0
     - \-
     - \-
   * - linear, row fast, up
     - r0c0
     - r1c0
     - r2c0
     - r0c1
     - r1c1
     - r2c1
     - \-
     - \-
   * - complement, column fast, up
     - r0c0
     - \-
     - r0c1
     - \-
     - r1c0
     - r2c1
     - r1c1
     - r2c0
   * - complement, column fast, down
     - r2c0
     - r1c1
     - r2c1
     - r1c0
     - \-
     - r0c1
     - \-
     - r0c0
   * - 2^1, column fast, up
     - r0c0
     - r1c0
     - r2c0
     - \-
     - r0c1
     - r1c1
     - r2c1
     - \-

Backgrounds
-----------

The data bit b (logical, b < width) written or expected at address
(bank, row, col) is the pattern bit XOR the operation's ``pol``. The column
parity pc is ``col_map[col][0]`` when the column mux is even and
``bit_map[b][0] ^ col_map[col][0]`` otherwise. The physical column of bit b is
``bit_map[b] * colmux + col_map[col]``. The row parity pr is ``row[0]``.

.. list-table::
   :header-rows: 1

   * - Code
     - Pattern
     - Bit b
   * - 0
     - solid
     - 0
   * - 1
     - checkerboard
     - pr ^ pc
   * - 2
     - row stripes
     - pr
   * - 3
     - column stripes
     - pc
   * - 4
     - walking ones
     - 1 when b equals the walk index (all 0 for a walk index of at least
       the width)
   * - 5
     - walking zeros
     - Inverse of walking ones
   * - 6
     - address unique
     - Bit (b mod aw) of ``{bank, row, col}`` packed with the instance's own
       widths, 0 when aw is 0
   * - 7
     - LFSR
     - ``lfsr[b mod 32]``

Slot pipeline and latencies
===========================

A slot is the command that the sequencer issues each cycle (``slot_t``, 77
bits). It is internal, but its fields define what a wrapper does and what
the fail tag reports.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 76:74
     - ``tmode``
     - Pass of a transparent run: 0 none, 1 prediction, 2 test, 3 check,
       4 close (see `Transparent runs`_)
   * - 73:72
     - ``kind``
     - Operation kind
   * - 71
     - ``pol``
     - Data polarity
   * - 70
     - ``first``
     - First slot of an element, counters load
   * - 69
     - ``advance``
     - Last slot at an address, counters step after it
   * - 68
     - ``clear``
     - First slot of a run (kind idle). All wrappers clear their fail counters,
       member or not.
   * - 67
     - ``dir``
     - Element direction
   * - 66
     - ``order``
     - Element order
   * - 65:64
     - ``mode``
     - Address mode
   * - 63:60
     - ``pow_bit``
     - i of the 2^i mode
   * - 59:57
     - ``bg.pattern``
     - Background pattern
   * - 56:49
     - ``bg.walk``
     - Walk index
   * - 48:17
     - ``bg.lfsr``
     - LFSR word
   * - 16:11
     - ``tag.pc``
     - Program counter of the element
   * - 10:8
     - ``tag.op``
     - Operation index within the element
   * - 7:0
     - ``tag.iter``
     - Background loop iteration

Latencies, in ``i_clk`` cycles from the cycle t in which a slot leaves the
sequencer:

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Slot at each wrapper of the group
     - t + ``FABRIC_LAT`` (1 for up to 8 instances, 2 for up to 64)
   * - Memory access on ``o_mem_*``, so that the read data of every
       wrapper returns in the same cycle
     - t + ``FABRIC_LAT`` + 6 - ``read_lat``
   * - Fail flag and compare result at the wrapper output, for all
       wrappers whatever their read latency
     - t + ``FABRIC_LAT`` + 8
   * - Fail flags back at the collector and the register file
     - t + ``FABRIC_LAT`` + 10
   * - Hold raised by this slot's FIFO entry seen by the sequencer
     - t + ``FABRIC_LAT`` + 11
   * - Drain of the group ends, when this is the group's last slot (cycle e)
     - t + ``FABRIC_LAT`` + 11 at the earliest
   * - Analyses of the group sealed
     - e + 2
   * - Next group taken by the sequencer
     - e + 2 at the earliest
   * - ``done`` rises and ``busy`` falls, after the last group
     - e + 2

Held cycles and a busy fail capture can delay the end of a drain. Only
members of the current group act on slots. The group changes only with the
pipeline drained.

Return paths
------------

Records and fail counts come back from the wrappers through registered OR
trees of ``FABRIC_LAT`` levels with a fan-in of at most 8. Requests reach the
wrappers through registered fan-out trees of the same depth. Only the
addressed wrapper answers, and every other wrapper drives 0, so the trees need
no select. Records and counts have trees of their own, because a pop and a
count read can reach two wrappers in the same cycle.

.. list-table::
   :header-rows: 1

   * - Path
     - Start (cycle u)
     - At the wrappers
     - Answer at the centre
   * - Record
     - Collector pop, with or without send
     - u + ``FABRIC_LAT``: the head entry is popped
     - u + 2 x ``FABRIC_LAT`` + 1: the entry, if sent, else 0
   * - Fail count or wrapper word
     - Word request of the register file
     - u + ``FABRIC_LAT``: the word of this cycle is taken (a ``TSTATE``
       clear is performed)
     - u + 2 x ``FABRIC_LAT`` + 1: the addressed word, 32 bits
   * - Count clear (START accepted)
     - Count request of the register file
     - u + ``FABRIC_LAT``: the count restarts at the fail of this cycle
     - none

At most one wrapper is sent a record per cycle. A pop without send (count
mode with a full log) discards the entry. The clear slot of a pass also
restarts every count.

Hold window and FIFO depth
--------------------------

Flow control is one registered hold at the sequencer. Its sources are the
wrapper fail FIFOs and the collector, and each of them leaves a register. The
wrapper holds are ORed in a leaf register and the root register, and the
collector's hold joins at the root register.

* W = ``FABRIC_LAT`` + 12 is the hold window: the wrapper's hold register,
  the two return tree registers, the sequencer's slot register, the fabric
  and the 8 cycles from the wrapper input to its FIFO push.
* P = ``FABRIC_LAT`` + 3 is the push-to-pop latency: the fail flag's two
  return registers, the collector's pop register and the pop fan-out.
* Every fail FIFO (wrapper and the collector's vector FIFO) holds W + P
  entries, 17 in builds of up to 8 instances and 19 in builds of up to 64.

A wrapper's hold request is high in cycle c + 1 exactly when its FIFO holds
P + 1 or more entries after the push and pop of cycle c. We take the count
after this cycle's push, so at most W - 1 further pushes arrive once the
request is high, and a FIFO that reaches P + 1 entries never holds more than
W + P.
A wrapper that fails on every read and is popped P cycles after each push
keeps P entries, so it drains at one record per cycle and never raises the
hold.

Fail capture
============

Each wrapper sends one fail flag per slot back to the collector, which logs
the failing reads of a slot in instance order. The log order is therefore slot
order, then instance order. The collector pops the failing wrapper's entry,
and the address and failing bits return to it ``record_lat()`` cycles later
(3 in builds of up to 8 instances, 5 in builds of up to 64). A record counts
in ``LOG_COUNT`` and ``LOG_TOTAL`` from the cycle after its data has arrived.
Per-instance counters in the wrappers see all fails without stalling. In a
run without abort and without saturation, the sum of ``FAIL_COUNT`` equals
``LOG_TOTAL`` plus ``LOG_OVERFLOW``, and each fail is logged once or counted,
not both.

* **Count mode** (``MODE.stop_en`` = 0). Fails are logged until the log holds
  16 records. Later fails are added to ``LOG_OVERFLOW`` and the run does not
  wait.
* **Stop mode** (``MODE.stop_en`` = 1). When the log holds ``stop_n`` + 1
  records the sequencer stops issuing. Slots already issued complete and their
  fails wait in the wrapper FIFOs. Once the hold window has drained,
  ``STATUS.stopped`` and ``IRQ_STATUS.stopped`` are set. The host reads the
  log and writes ``CTRL.RESUME``, which empties the log and continues issue
  where it stopped. Nothing is replayed, so the memory state and the fail
  sequence (``LOG_TOTAL`` records in order) equal those of a straight run.
  Note that memories are not accessed while stopped, so retention exposure
  grows with the stopped time, and a fault that depends on elapsed time can
  behave differently.

Fail log
--------

Record r (0 to 15) is at words 0x100 + 8r to 0x100 + 8r + 7. Records
0 to ``LOG_COUNT`` - 1 are valid. A record that is not held reads 0. A held
record does not change until START, RESUME or reset.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 3:0
     - Column
   * - 0
     - 19:4
     - Row
   * - 0
     - 21:20
     - Bank
   * - 0
     - 28:24
     - Instance
   * - 0
     - 31
     - Valid
   * - 1
     - 7:0
     - Tag iteration
   * - 1
     - 10:8
     - Tag operation index
   * - 1
     - 16:11
     - Tag program counter
   * - 1
     - 24:17
     - Background walk index
   * - 1
     - 27:25
     - Background pattern
   * - 2
     - 31:0
     - Background LFSR word
   * - 3 to 7
     - 31:0
     - Failing bits 31:0, 63:32, 95:64, 127:96 and 143:128 (word 7 bits 15:0),
       1 = mismatch

Address fields are the wrapper's own coordinates (``mem_addr_t``), not the
packed port address.

Hold protocol
-------------

The cycle-level rules of stop, resume and abort between the sequencer, the
fabric, the wrapper FIFOs, the collector and the log, including a core reset
during a stop, are in the note "Fail capture hold protocol", together with the
hold window and the FIFO depths. They keep the rules above and in
`Requests that meet`_.

Redundancy analysis
===================

Each instance has its own analysis. It takes the compare result of each read
without stalling and keeps the lines promoted in the current pass and a fault
store of cells. A cell is a pair of a row address ``{bank, row}`` and a data
bit index, both in the wrapper's own coordinates. A spare row replaces one
``{bank, row}``, and a spare column replaces one data bit across the instance
whatever the column mux, so the column address of a read plays no part. Row
addresses are compared on the instance's own bank and row bits, and failing
bits at and above the instance's width are ignored.

R and C below are the instance's spare rows and spare columns. The fault
store holds 2 x R x C cells. An instance with R = 0 or C = 0 has no store and
needs none, because every fail then promotes a line or ends the analysis.

Seed
----

At the start of each pass (``i_pass_start``) the analysis drops its state and
any search still running and takes the applied repair word as its seeded
word, with the fields of spares the instance does not have cleared. Seeded
spares that are enabled count as used and keep their indices. The free rows
and free columns are the instance's spares that are not enabled in the
seeded word. A compare result in the cycle of the pass start is dropped.

Must-repair per read
--------------------

Reads with at least one failing bit are taken one at a time in arrival order,
each against the state the previous read left. For a read of row address a
with failing bits F, the first of these steps that applies is performed:

1. The instance is unrepairable already. The read is ignored.
2. a is a seeded row, or F holds a seeded column. The instance becomes
   unrepairable, because the spare itself is faulty. A seeded line is never
   treated as covered and never gets a second spare.
3. a is a row promoted in this pass. The read is covered.
4. F' is F without the columns promoted in this pass. If F' is empty the read
   is covered.
5. F' holds more bits than the free columns. Row a is promoted at once.
6. Otherwise the bits of F' are taken as cells (a, b), lowest bit first:

   a. Column rule. If the distinct rows of the store cells in column b,
      together with a, outnumber the free rows, column b is promoted.
   b. Row rule. If the distinct columns of the store cells in row a, together
      with b, outnumber the free columns, row a is promoted and the remaining
      bits of the read are covered.
   c. Otherwise the cell is stored unless the store holds it already. A cell
      that finds the store full makes the instance unrepairable.

A promoted line takes the lowest free spare index of its kind, and its cells
leave the store. A promotion that finds no free spare of its kind makes the
instance unrepairable. The rules are checked only for the row and the columns
of the read in hand. A stored line that exceeds the free spares only after a
later promotion is left to the search.

Search
------

After ``i_seal`` and after every result up to and including the seal cycle
has been taken, the remaining store is searched sequentially. With fr free
rows and fc free columns left, the search tries the sets S of columns that
occur in the store with at most fc members. Sets are ordered by size, then by
their lower column, then by their higher column, so the empty set comes
first. The first set for which the store cells outside S lie on at most fr
distinct rows is the cover. Its columns take free column spares in ascending
bit order and those rows take free row spares in ascending ``{bank, row}``
order, each at the lowest free index. If no set qualifies, the instance is
unrepairable. An empty store is covered by the empty set.

Every promotion is forced, and the store cannot overflow while a cover
exists. The verdict is therefore repairable exactly when no fail lies on a
seeded line and the free spares can cover every fail of the pass.

Results
-------

.. list-table:: Verdicts
   :header-rows: 1

   * - Code
     - Verdict
     - Condition
     - Repair word
   * - 0
     - clean
     - No read of the pass failed.
     - The seeded word
   * - 1
     - repairable
     - Every fail is covered.
     - The seeded word plus each spare promoted or chosen by the search in
       this pass, enabled, with its row address or bit index
   * - 2
     - unrepairable
     - No cover exists with the free spares, or a seeded spare failed.
     - The seeded word
   * - 3
     - not run
     - Not selected, not yet analyzed, or no retest pass
     - 0

An instance without spares is unrepairable on its first fail.

``o_valid`` rises at most 8 + 2E + E(E + 1)/2 cycles after the ``i_seal``
cycle, where E = 2 x R x C is the store size (176 cycles for four spare rows
and two spare columns). ``o_busy`` is high from the cycle after ``i_seal``
until ``o_valid`` rises. The verdict and the word are held until the next
pass start, and while ``o_valid`` is low the verdict reads "not run" and the
word reads 0. An instance that saw no ``i_seal`` since its pass start keeps
``o_valid`` low. Seals after the first and compare results after the seal
are ignored until the next pass start.

``RA_STATUS.valid`` rises in the cycle after the last selected instance's
``o_valid``. Until then the verdict of an instance still searching reads "not
run". A run with ``INST_SEL`` = 0 (error 6) that is not transparent raises it
at once with every verdict "not run", and a ROM run leaves it at 0 with every
verdict "not run". Verdict fields of instances at or above ``NUM_INST``
read 3.

The analyses of a group are sealed two cycles after the group has drained
(cycle e + 2 in `Slot pipeline and latencies`_), when its program ran to the
end. The drain that ends a ROM run, a run with ``INST_SEL`` = 0 or a group
stopped by an error seals nothing. An ABORT accepted before cycle e leaves
the group unsealed. One accepted in cycle e or later lets the group seal, and
the run still ends aborted.

A run that ends aborted or with errors 1 to 5 leaves ``RA_STATUS.valid`` at 0
until the next START, because its passes did not finish and a verdict of a
partial pass must not reach the fuses. Verdicts of instances whose pass was
sealed before the end stay readable for diagnosis. As after any run without
valid analysis, PROGRAM is refused and CAPTURE takes the applied word of every
instance.

Repair words
------------

``repair_word_t`` is 94 bits. Spare row k (0 to 3) is in bits 19k+18:19k as
``{en, bank[1:0], row[15:0]}``. Spare column k (0 to 1) is in bits
76+9k+8:76+9k as ``{en, bit[7:0]}``. Fields of spares that the instance does
not have are 0.

The merged word stays in the instance's analysis and the applied word in its
wrapper. No register reads either of them directly. A host reads the words of
the last run with CAPTURE followed by one SHIFT per instance (see
`Repair chain and retest`_).

Repair chain and retest
=======================

Each instance has a chain segment beside its wrapper and analysis. The
segments form one serial shift register that runs from the chain controller
through segment N - 1 down to segment 0 and back into the controller. Between
an instance and the controller only single bits pass: the verdict, the
analysis valid and busy flags, and the serial data. No repair word travels in
parallel between an instance and the controller.

Segments
--------

A segment holds only the spares that its instance has, so instance i adds
L\ :sub:`i` = 19 x SR\ :sub:`i` + 9 x SC\ :sub:`i` bits, where SR\ :sub:`i` and
SC\ :sub:`i` are its spare rows and spare columns. Spare row k is in segment
bits 19k+18:19k as ``{en, bank[1:0], row[15:0]}``, and spare column k follows
in bits 19 SR\ :sub:`i` + 9k + 8 : 19 SR\ :sub:`i` + 9k as ``{en, bit[7:0]}``.
Expanding a segment into a ``repair_word_t`` moves each field to its place in
the word and sets the fields of absent spares to 0. Compressing a word drops
those fields. An instance without spares has no segment and adds no flop.

The chain length ``CHAIN_LEN``, the sum of all L\ :sub:`i`, is a constant of
the build.

.. list-table::
   :header-rows: 1

   * - Build
     - ``CHAIN_LEN``
     - Instances without spares
   * - default
     - 413
     - none
   * - max
     - 1532
     - 2
   * - pnr
     - 0
     - all 8
   * - lean
     - no repair chain
     - all 3

Bit 0 of a segment leaves it first, and segment 0 leaves the chain first, so
the segments pass the controller in ascending instance order. The controller
holds one flop of the loop, its serial output register. A rotation is
therefore ``CHAIN_LEN`` + 1 shifts (414 in the default build, 1,533 in max and
1 in pnr), after which every segment holds what it held before, unless a word
was put in its place. Every serial hop runs from
flop to flop. Shift enable, capture, update and clear reach every segment
through a registered fan-out tree with at most 8 loads per node, at a fixed
latency of 3 cycles in every build. The controller delays its own shift enable
by the same 3 cycles, so its loop flop shifts with the segments. A build with
``CHAIN_LEN`` = 0 still completes every command.

Segments are cleared by core reset and by the clear of a fuse load. A
rotation that has started always completes, and only a reset stops it.

Chain commands
--------------

Commands are written to ``CHAIN_CTRL``, one bit at a time. A write with more
than one of bits 3:0 set is refused, and a write with none of them set is
accepted and does nothing. Every command is refused while a run is busy, the
fuse controller is busy or the chain is busy.

.. list-table::
   :header-rows: 1

   * - Command
     - Action
   * - CAPTURE
     - Loads every segment from its own instance. While ``RA_STATUS.valid``
       is 1, an instance whose latest verdict is clean or repairable takes
       its merged word, compressed. Every other instance, and every instance
       while ``RA_STATUS.valid`` is 0, takes its applied word. The latest
       verdict is the one of the last pass of the last run, so it is read in
       ``RETEST_VERDICT`` after a repair-and-retest run and in ``RA_VERDICT``
       otherwise. After a run with ``INST_SEL`` = 0 every verdict reads "not
       run", so every instance takes its applied word, even where its
       analysis still holds an older result.
   * - SHIFT
     - Rotates the chain once. As the segment of ``CHAIN_INST`` passes the
       controller, it is expanded and written into ``CHAIN_WORD0`` to
       ``CHAIN_WORD2`` in one cycle. An instance without spares gives a
       window of 0.
   * - REPLACE
     - Rotates the chain once and puts the window, compressed to the spares
       of ``CHAIN_INST``, in place of that instance's segment. Window fields
       of spares that the instance does not have are ignored, and an instance
       without spares is left as it is. The window does not change.
   * - UPDATE
     - Expands every segment and writes it into its own wrapper's applied
       repair register. ``o_mem_repair`` changes for all instances in the
       same cycle. Refused while ``CHAIN_STATUS.valid`` is 0.

With ``CHAIN_INST`` at or above ``NUM_INST``, SHIFT and REPLACE rotate the
chain and change neither the window nor any segment. Commands of the fuse
controller and the retest hand-over never change the window or
``CHAIN_INST``.

``CHAIN_STATUS.busy`` rises in the cycle in which a command is accepted. It falls
once every segment, and for UPDATE every wrapper, has acted on the command, so
a START or fuse command accepted after that sees the result. The block
guarantees the bounds below, which the tests check. The design itself keeps
busy high for the exact number of cycles given beside each bound. Counted from
the cycle a in which the ``CHAIN_CTRL`` write is accepted, busy is high from
cycle a, so a SHIFT keeps it high up to cycle a + ``CHAIN_LEN`` + 4.

.. list-table:: Busy cycles, exact and (bound)
   :header-rows: 1

   * - Command
     - Any build
     - Default build
     - max
     - pnr
   * - CAPTURE, UPDATE
     - 4 (8)
     - 4 (8)
     - 4 (8)
     - 4 (8)
   * - SHIFT, REPLACE
     - ``CHAIN_LEN`` + 5 (``CHAIN_LEN`` + 16)
     - 418 (429)
     - 1,537 (1,548)
     - 5 (16)

The other events of a command fall in these cycles:

* UPDATE changes ``o_mem_repair`` of every instance in cycle a + 4. The bound
  is 8 cycles after acceptance.
* CAPTURE sets ``CHAIN_STATUS.valid`` and ``CHAIN_STATUS.captured``, and
  UPDATE clears ``CHAIN_STATUS.captured``, in cycle a + 1, while busy is still
  high.
* A SHIFT with ``CHAIN_INST`` below ``NUM_INST`` writes the three window
  words together in cycle a + stop + 4, where stop is the chain position at
  which the segment of ``CHAIN_INST`` ends (the sum of L\ :sub:`j` over the
  instances j up to ``CHAIN_INST``). Because stop is at most ``CHAIN_LEN``,
  this is always before busy falls. REPLACE leaves the window as it is.

The applied repair registers change only at an UPDATE, whether written by the
host, made by the retest hand-over or made at the end of a good fuse load.
They are cleared only by ``i_por_n``. Between power-on resets the applied
word of each instance is the expansion of its segment at the last UPDATE,
that is the word last captured, loaded or replaced.

Chain status
------------

The chain content is valid when it holds a complete set of words that may be
applied. ``CHAIN_STATUS.valid`` is set by every CAPTURE (from the host, the
retest hand-over or PROGRAM) and by a fuse load that ends with an update. It
is cleared by core reset and whenever a fuse load clears the segments, which
happens at the start of every attempt and after a corrupt last attempt, so a
load that ends blank or corrupt leaves it at 0. Finished rotations (SHIFT,
REPLACE, PROGRAM) keep it. Segments cleared or cut short by a core reset are
therefore never applied by UPDATE. A host rebuilds the chain after a core
reset with CAPTURE, which then takes the applied word of every instance,
since ``RA_STATUS.valid`` reads 0 after reset.

.. list-table:: ``CHAIN_STATUS``
   :header-rows: 1

   * - Bit
     - Field
     - Meaning
   * - 0
     - ``busy``
     - A host command, or the capture and update of the retest hand-over, is
       in progress. The use of the chain by the fuse controller shows in
       ``FUSE_STATUS.busy`` only.
   * - 1
     - ``window``
     - The last SHIFT or REPLACE read the segment of ``CHAIN_INST`` into the
       window or wrote it from there. Set when a SHIFT or REPLACE with
       ``CHAIN_INST`` below ``NUM_INST`` ends. Cleared when SHIFT or REPLACE
       starts, when ``CHAIN_INST`` or the window is written, and when
       segments are changed by CAPTURE or by the fuse controller.
   * - 2
     - ``captured``
     - Set by every CAPTURE. Cleared by every UPDATE, including those of the
       retest hand-over and of a fuse load, and when a fuse load clears the
       segments.
   * - 3
     - ``valid``
     - The chain content is valid, as described above.

Fuse controller access
----------------------

The fuse controller uses the chain in the steps below and starts each step
only after the previous one has finished. Fuse commands are refused while the
chain is busy, and chain commands while the fuse controller is busy, so the
two never use the chain at the same time.

.. list-table::
   :header-rows: 1

   * - Step
     - Action
   * - Clear
     - Clears every segment. ``CHAIN_STATUS.valid`` falls.
   * - Capture
     - Acts as CAPTURE while ``RA_STATUS.valid`` is 1 (PROGRAM only).
   * - Update
     - Acts as UPDATE and sets ``CHAIN_STATUS.valid`` (end of a good load).
   * - Open
     - Starts a rotation. Nothing shifts until the first advance.
   * - Advance to instance t
     - The rotation runs until segment t has passed the controller and then
       pauses. A load puts the record's word, compressed, in place of
       segment t. PROGRAM collects segment t, expanded. Each target of a
       rotation lies above the previous one, and all targets of one rotation
       are either substituted (load) or collected (PROGRAM), never mixed.
   * - Close
     - The rotation runs on until it has made all of its ``CHAIN_LEN`` + 1
       shifts.

A clear, capture or update given in cycle t reaches the segments at the end of
cycle t + 3, and an update changes ``o_mem_repair`` in cycle t + 4. Over one
rotation the fuse controller waits on the chain, from each advance to its
answer and from the close to the end of the rotation, for ``CHAIN_LEN`` + 4
cycles in all, plus one cycle for each record of an instance without spares.
A rotation of the fuse controller therefore adds at most ``CHAIN_LEN`` + 16
cycles to the command besides its pauses, as long as a fuse segment holds at
most 12 records of instances without spares. PROGRAM never writes such a
record, so only a hand-made image can exceed the bound. How a load and
PROGRAM use these steps is described in `Load`_ and `Programming`_.

Retest
------

A START with ``MODE.retest`` = 1 runs the program (test pass), waits for the
analysis, performs CAPTURE and UPDATE, and runs the same program again on the
same instances (retest pass), seeded with the repair just applied. The test
pass verdicts go to ``RA_VERDICT``, the retest pass verdicts to
``RETEST_VERDICT``. The retest pass starts with a clear slot, so
``INST_FAIL``, ``FAIL_COUNT``, the log and ``STATUS.fail`` describe the
retest pass. ``done`` rises after the retest pass, and ``RA_STATUS.valid``
refers to the retest analysis.

Between the passes ``STATUS.busy`` stays 1 and the hand-over runs in the
steps below. Cycle v is the first cycle in which ``RA_STATUS.valid`` reads 1
after the test pass has drained, and the capture is given in cycle
c = v + 2. A capture or update given in a cycle acts as the matching chain
command accepted in that cycle.

.. list-table:: Hand-over cycles
   :header-rows: 1

   * - Cycle
     - Step
     - Seen at the registers and pins
   * - v + 1
     - The hand-over starts.
     - ``CHAIN_STATUS.busy`` reads 1 from this cycle.
   * - c
     - Capture given. Every instance whose test verdict is clean or
       repairable takes its merged word, and every other instance takes its
       applied word.
     - ``CHAIN_STATUS.captured`` and ``CHAIN_STATUS.valid`` read 1 from
       c + 1.
   * - c + 1
     - Update given. It applies the captured words.
     - ``CHAIN_STATUS.captured`` reads 0 from c + 2. ``o_mem_repair`` of
       every instance changes in c + 5.
   * - c + 7
     - Retest pass start.
     - ``CHAIN_STATUS.busy`` reads 0 from this cycle. From c + 8
       ``RA_STATUS`` reads 0x4 (``valid`` 0, bit 2 set), and ``INST_FAIL``
       and the log read 0. ``FAIL_COUNT`` clears with the clear slot, as
       after START.

``RA_STATUS.valid`` reads 1 from v to c + 7, and ``RETEST_VERDICT`` reads
"not run" until the retest analysis ends. ``RA_STATUS[2]`` is cleared at
START, so a retest run that ends before its retest pass leaves it at 0.

An ABORT ends the wait. No step is given after the cycle in which the ABORT
is accepted, and a step given in or before that cycle completes. An update
given in the accepted cycle itself is therefore applied. The run ends as
listed below for each cycle of the ABORT. The table gives ``CHAIN_STATUS``
after its ``busy`` has fallen, because ``done`` can rise before a step in
progress has finished.

.. list-table:: ABORT during the hand-over
   :header-rows: 1

   * - ABORT accepted
     - Outcome
     - ``CHAIN_STATUS``
   * - Before c
     - Nothing is captured or applied.
     - Unchanged by the run
   * - In c
     - The capture is made and not applied. It stays in the segments.
     - 0xC (``captured``, ``valid``)
   * - From c + 1 to c + 6
     - The capture is made and applied, and the retest pass does not start.
     - 0x8 (``valid``)
   * - In c + 7 or later
     - The retest pass has started, and the ABORT ends it.
     - 0x8 (``valid``)

The applied repair is therefore either the one from before the run or the
captured one, for every instance alike. If it changes, ``o_mem_repair``
changes in cycle c + 5, at most 4 cycles after the ABORT is accepted.

The aborted run ends with ``aborted`` = 1, ``RA_VERDICT`` keeps the test
pass verdicts and ``RETEST_VERDICT`` reads "not run". As after any aborted
run, ``RA_STATUS.valid`` stays 0 until the next START, so PROGRAM is refused
and a CAPTURE takes the applied word of every instance. When the ABORT is
accepted before c + 7, ``INST_FAIL``, ``FAIL_COUNT``, the log and
``STATUS.fail`` describe the test pass and ``RA_STATUS`` reads 0. From
c + 7 on they describe the retest pass up to the ABORT, and ``RA_STATUS``
reads 0x4. A core reset in the wait ends the run as described in
`Resets in mid-operation`_.

A retest run with ``INST_SEL`` = 0 ends with error 6 before any pass, so
nothing is captured or applied.

Fuses
=====

Fuse macro port
---------------

The macro holds 256 words of 39 bits and is modeled in the testbench. Words
read 0 when blank, and a programmed bit reads 1.

* **Read.** ``o_fuse_addr`` is stable while ``o_fuse_sense`` is high for
  ``FUSE_SENSE`` cycles. ``i_fuse_rdata`` is sampled in the last of those
  cycles.
* **Program.** ``o_fuse_addr`` and ``o_fuse_bit`` are stable while
  ``o_fuse_pgm`` is high for ``FUSE_PULSE`` cycles. One bit is programmed per
  pulse.
* ``o_fuse_sense`` and ``o_fuse_pgm`` are never high together, and both are
  low for at least one cycle between operations.

Each operation takes its length from ``FUSE_SENSE`` or ``FUSE_PULSE`` as they
stand in the cycle before its strobe or pulse rises, so a write to them while
busy takes effect from the next operation. A write seen from the cycle in
which a strobe or pulse rises reaches only the operations after it.
The outputs are gated with core reset, so a pulse in progress drops in the
cycle in which the reset arrives and the port stays at 0 until it ends.

Word code
---------

A fuse word is a Hsiao (39,32) SEC-DED codeword with data in bits 31:0
and check bits in 38:32. Data bit j has the column H[j] below, and check bit c
is the XOR of the data bits j whose column has bit c set. The column of check
bit c is the single bit c.

.. list-table::
   :header-rows: 1

   * - Data bits
     - Columns
   * - 0 to 7
     - 0x07 0x0B 0x0D 0x0E 0x13 0x15 0x16 0x19
   * - 8 to 15
     - 0x1A 0x1C 0x23 0x25 0x26 0x29 0x2A 0x2C
   * - 16 to 23
     - 0x31 0x32 0x34 0x38 0x43 0x45 0x46 0x49
   * - 24 to 31
     - 0x4A 0x4C 0x51 0x52 0x54 0x58 0x61 0x62

The syndrome is the recomputed check bits XOR the stored ones. A zero syndrome
means no error. A syndrome equal to one column is corrected in that bit. Any
other syndrome is uncorrectable. Two word classes are recognized on the raw
bits before decoding:

* **blank**, at most one bit set, which decodes to 0
* **void**, at most one bit clear, a header position burnt to all ones

Image format
------------

The image is a sequence of segments from word 0, one per programming session,
followed by blank words. A segment is:

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - 0
     - Header: [31:16] 0xC5B0, [15:8] length check, [7:0] segment length L
       in words
   * - 1 + 4m
     - Record m, word 0: [4:0] instance, other bits 0
   * - 2 + 4m to 4 + 4m
     - Record m, words 1 to 3: repair word bits 31:0, 63:32 and 93:64
   * - L - 2
     - CRC-32C of the data bits of words 0 to L - 3
   * - L - 1
     - Commit word 0xF3CF3CF3

L is 4 x records + 3, at least 7. The length check is the CRC-8 of L with
polynomial 0x07, initial value 0 and no reflection or final XOR (CRC-8/SMBUS,
which gives 0xF4 for the ASCII string "123456789"), so L = 7 gives 0x15. Any
two valid headers then differ in at least six of their 39 bits, so up to four
flipped bits never turn one valid header into another, and the load takes a
header that decodes as written. The load takes all 32 data bits of record
word 0 as the instance number, so a set bit above bit 4 fails the instance
check. Bits 31:30 of record word 3 are written 0 and ignored.

The CRC is CRC-32C as used by iSCSI (polynomial 0x1EDC6F41, reflected,
initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF), fed each data word as four
bytes, bits 7:0 first. It gives 0xE3069283 for the ASCII string "123456789".
An error confined to one word is then a burst of at most 32 bits, which the
CRC always detects.

Example: one record for instance 3 with spare column 0 on bit 5 gives the raw
words 0x49C5B01507, 0x0C00000003, 0x0000000000, 0x0000000000, 0x4F00105000,
0x7216A92D02 and 0x05F3CF3CF3.

Load
----

A load walks the array from word 0 and reads each word at most once. The
commit position of a segment is read right after its header. Two failures let
the walk read on while the words that follow are blank, so that RECOVER can
find a partial word at the image end: a header position that fails step 3, and
a commit word with at most one set bit outside 0x05F3CF3CF3 once the segment's
other words have passed step 5. The walk then stops at the first word that is
not blank. At each header position p:

1. A blank word ends the image at p. All words from p to 255 must be blank.
2. A void word is skipped as one word.
3. Otherwise the word must decode to a valid header (tag 0xC5B0, L at least
   7, L - 3 a multiple of 4 and bits 15:8 the length check of L), and p + L
   must not exceed 256.
4. If the commit position p + L - 1 is blank, the segment is interrupted. It
   is skipped without reading its other words, whatever they hold, and the
   interrupted flag is set.
5. Otherwise the commit word must decode to 0xF3CF3CF3, the other words of
   the segment must decode, the CRC must match, instance numbers must be
   below ``NUM_INST`` and must rise strictly from each record of the segment
   to the next, and no record may enable a spare the instance does not have.
6. The walk continues at p + L.

Any failed check makes the image corrupt. A corrupt attempt is retried up to
``FUSE_RETRY[3:0]`` more times. Each attempt reads ``FUSE_RETRY[3:0]`` when it
ends. When the last attempt is corrupt, nothing is
applied. An array of blank words only is blank, and an array of void words
only is corrupt. Otherwise the records of good segments are applied in order,
the last record of an instance wins, and instances without a record get the
zero word.

The records reach the wrappers through the repair chain (see
`Fuse controller access`_). Every attempt starts by clearing the chain
segments. Each fuse segment that the walk does not skip is streamed into the
chain in one rotation, which pauses while words are sensed. Once the four
words of a record have been read, the rotation runs on until the record's
instance has passed the controller, with the record's word in place of that
instance's chain segment, and pauses again. Chain segments pass the
controller in ascending instance order, which is why the records of a fuse
segment must ascend (step 5). After the last record the rotation completes,
and then the walk continues. A check that fails inside a fuse segment still
lets the rotation complete before the attempt ends. A later fuse segment
streams over the chain again, so the last record of an instance wins.

Only a good image ends with an update, which sets ``CHAIN_STATUS.valid`` and
changes the applied repair of all instances in one cycle. A blank image
applies nothing, so the applied repair stays as it was and
``CHAIN_STATUS.valid`` stays 0. After a corrupt last attempt the chain
segments are cleared again and ``CHAIN_STATUS.valid`` stays 0, so no streamed
record can be applied later.

Each word read keeps the controller busy for S + 2 cycles, where S is
``FUSE_SENSE``, or 1 when it is 0. Each fuse segment whose rotation starts,
whether its checks pass or not, adds ``CHAIN_LEN`` + 5 cycles, and each of its
records adds at most 4 more while the rotation runs on to that record's
instance. Because a record takes four words, an attempt that streams G fuse
segments takes at most 256 x (S + 3) + 4 + G x (``CHAIN_LEN`` + 16) cycles. G
is at most 36, because a fuse segment has at least 7 words. A blank attempt at
the reset values takes 2,562 cycles, and an attempt with one fuse segment takes
at most 3,249 cycles in the default build.

Power-on load
~~~~~~~~~~~~~

``i_por_n`` sets a load-pending flag that only it can set and only a finished
load (whatever its result) clears. A load starts in the first cycle after core
reset is released while the flag is set, and a core reset in mid-load restarts
it from the beginning, so the load completes after any sequence of the two
resets. ``o_repair_valid`` rises at the end of a load whose image is blank or
good, and after any UPDATE. It stays low after a corrupt power-on load and is
cleared only by ``i_por_n``.

The power-on load starts with the reset values of the fuse registers,
because core reset has just set them. It sets ``IRQ_STATUS.fuse`` when it
ends but leaves ``FUSE_STATUS.result`` unchanged.

Programming
-----------

PROGRAM appends one segment. The segment holds one record, in instance order,
for every instance whose test pass or retest pass verdict of the last run is
repairable and neither verdict is unrepairable. The record holds the latest
merged repair word. A repair applied with UPDATE but not found by an analysis
of the last run is not programmed. The command runs these steps and stops at
the first one that gives a result:

1. The image is scanned like a load, with the same retries, but the chain is
   not used and nothing is applied. A corrupt image gives "image corrupt".
2. If no instance qualifies, the result is "nothing to do".
3. The segment is placed at the image end. If the word there has a set bit
   outside the header codeword, that word is voided first and the segment
   starts one word later. If the segment, with that shift, would run past
   word 255, the result is "no room". A word there that no longer reads
   blank gives "verify failed". Nothing is written in any of these cases.
4. The words are written in address order, header first and commit last.

The records come from the chain. Once steps 1 to 3 have passed, and before
any word is written, PROGRAM performs a capture of its own as CAPTURE does,
which sets ``CHAIN_STATUS.valid`` and ``CHAIN_STATUS.captured``. It writes the
header, whose length follows from the number of qualifying instances, and then
rotates the chain once. The rotation runs until the next qualifying instance
has passed the controller, takes that instance's chain segment, expanded, as
the record's word, and pauses while the record's four words are programmed.
After the last record the rotation completes, and the CRC and commit words
follow. A verify failure in a record still lets the rotation complete before
the command ends. With N records the rotation adds at most ``CHAIN_LEN`` +
4N + 8 cycles to the time spent on the fuse macro. PROGRAM leaves the
captured words in the chain without applying them, and a PROGRAM that ends in
steps 1 to 3 leaves the chain as it was.

Each word is read before its pulses, and a word that is not blank then ends
the command with "verify failed" without a pulse. Only target bits that read
0 are pulsed, lowest bit first. After its pulses each word is read back. It
passes when it decodes to its target data with every target bit set. Bits
still at 0 are pulsed again up to ``FUSE_RETRY[11:8]`` more times, and only
while no set bit lies outside the target, apart from one stray bit that the
blank word already had. A word that still fails ends the command with
"verify failed", and the commit word is not written. The next load skips
the segment as interrupted (step 4 of `Load`_) and still applies the
segments before it, and the next PROGRAM appends after it.

A word is voided by pulsing every bit that reads 0. Bits still at 0 are pulsed
again up to ``FUSE_RETRY[11:8]`` more times until the word reads all ones. If
bits remain at 0, the void passes as long as the word reads void.

A word that is not blank at the start is never written, except by a void or
by RECOVER below.

Recovery and raw reads
~~~~~~~~~~~~~~~~~~~~~~

RECOVER repairs what a reset in mid-programming can leave at the end of the
image. It scans the image like PROGRAM. A blank or good image gives "nothing
to do". It repairs two kinds of partial word, each only when blank words alone
follow it:

* A partial header is a header position that fails the checks of step 3 of
  the load. RECOVER voids it, the loader then skips it as one void word, and
  the next PROGRAM appends after it.
* A partial commit word is the commit position of a segment whose other words
  pass step 5. It is neither blank nor decodes to 0xF3CF3CF3, and it has at
  most one set bit outside the commit codeword 0x05F3CF3CF3. RECOVER pulses
  its missing bits with the read-back rule of PROGRAM, so the next load
  applies the segment.

A load reports both cases as corrupt. In any other corrupt image RECOVER
writes nothing and the result is "image corrupt".

READ reads once the word that ``FUSE_ADDR`` names when READ is accepted.
``FUSE_RDATA`` takes its raw data bits and ``FUSE_RCHECK`` its raw check bits
with the flags of the decoder. A syndrome equal to one column sets "one bit
corrected", any other nonzero syndrome sets "uncorrectable", and the blank and
void flags give the word classes. LOAD performs a load as at power-on, with
the current register values.

Fuse commands and status
------------------------

Commands are refused while a run or a chain operation is busy or the fuse
controller is busy. PROGRAM is also refused while ``RA_STATUS.valid`` is 0.
A write to ``FUSE_CMD`` with more than one of bits 3:0 set is refused. Bits
31:4 are ignored, and a write of 0 does nothing and is not refused. The
timing, retry and address registers can be written while busy.

``FUSE_STATUS.busy`` (and ``STATUS.fuse_busy``) rises in the cycle in which a
command is accepted and is high whenever the load-pending flag is set. It
reads 0 from the cycle in which ``IRQ_STATUS.fuse`` first reads 1.

.. list-table:: ``FUSE_STATUS``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``busy``
     - A load or command is running
   * - 1
     - ``pending``
     - The load-pending flag
   * - 2
     - ``blank``
     - The last load found a blank array
   * - 3
     - ``corrupt``
     - The last load found a corrupt image
   * - 4
     - ``interrupted``
     - The last load skipped at least one interrupted segment
   * - 5
     - ``applied``
     - The last load applied an image
   * - 6
     - ``void``
     - The last load skipped at least one void word
   * - 11:8
     - ``attempts``
     - Attempts of the last load, saturating at 15
   * - 14:12
     - ``result``
     - Result of the last command: 0 none, 1 ok, 2 nothing to do, 3 no room,
       4 verify failed, 5 image corrupt

.. list-table:: Results of each command
   :header-rows: 1

   * - Command
     - Results
   * - LOAD
     - ok (image blank or good), image corrupt
   * - PROGRAM
     - ok, image corrupt, nothing to do, no room, verify failed
   * - RECOVER
     - ok, nothing to do (image blank or good), image corrupt, verify failed
   * - READ
     - ok

Bits 2 to 11 and ``FUSE_IMAGE`` are cleared only by ``i_por_n`` and are
rewritten by each load. ``FUSE_IMAGE`` is also rewritten by the scan of
PROGRAM and RECOVER. The image end is the first blank header position, or 256.
After a corrupt scan it holds the header position at which the walk stopped,
and both counts read 0. The result field is cleared by core reset.

ROM test
========

A START with ``MODE.src`` = 3 sweeps each ROM selected in ``ROM_SEL`` in
parallel, reading addresses 0 to depth - 1 upwards, one per cycle, with
``o_rom_test_mode`` high. ``INST_SEL`` and ``MODE.retest`` are not used, the
SRAM instances stay functional, and an empty ``ROM_SEL`` ends the run with
error 6. Each read word d, with the bits at or above the ROM width taken as 0,
is folded into 32 bits, f = XOR of ``d[32k+31:32k]`` for k = 0 to 4.
The MISR starts at 0xFFFFFFFF and steps by
``m = ((m << 1) ^ (m[31] ? MISR_POLY : 0)) ^ f``. At the end ``ROM_SIG[r]`` is
compared with ``ROM_EXP[r]``, ``ROM_STATUS`` is updated, and ``STATUS.fail``
is set if any swept ROM differs.

Sweep timing
------------

The sweep is as long as the deepest selected ROM. A shallower ROM reads its
own words in the first cycles of the sweep and then stays idle, still in test
mode, until the run ends. With ``o_busy`` rising in cycle S and ``o_done`` in
cycle D:

* ``o_rom_test_mode`` of each selected ROM rises in cycle S + 2 and falls in
  cycle D + 1. Unselected ROMs stay functional.
* Address a of every selected ROM is read in cycle S + ``FABRIC_LAT`` + 4 + a.
  The address bits at or above the ROM's own address width are 0.
* ``RUN_CYCLES`` = D - S = the deepest selected depth + ``FABRIC_LAT`` + 15,
  which is 1,040 for the ROM of the default build.

ROM results
-----------

A ROM is swept when its read of address depth - 1 was presented on its port
during the run. ``ROM_STATUS`` reads 0 while any run is busy. ``ROM_SIG``
keeps its old values until the run ends, and then only the swept ROMs take
their new signature. Both change in the cycle in which ``STATUS.done`` rises,
so a read that sees ``done`` = 1 sees the new values. Runs with another
``MODE.src`` leave all ROM registers unchanged.

.. list-table:: ROM registers after a ROM run
   :header-rows: 1

   * - The run
     - ``ROM_STATUS``
     - ``ROM_SIG[r]``
     - ``STATUS.fail``
   * - Ends normally
     - Swept bit of each selected ROM set, differ bit set where ``ROM_SIG``
       differs from ``ROM_EXP``
     - Signature of each selected ROM
     - Any differ bit set
   * - Ends by ABORT
     - As above, for the ROMs swept before the ABORT stopped issue
     - Signature of the swept ROMs, old value for the others
     - Any differ bit set
   * - Ends with error 6
     - 0
     - Unchanged
     - 0
   * - Is cut by a core reset
     - Reset value 0
     - Reset value 0
     - Reset value 0

An ABORT stops issue at once and lets the reads in flight finish, so a ROM
whose last word was already read still counts as swept. ``o_rom_test_mode``
falls in the cycle after ``o_done`` rises, as at a normal end. A core reset
drops ``o_rom_test_mode`` at the first ``i_clk`` edge in reset and returns
``MISR_POLY``, ``ROM_SEL`` and ``ROM_EXP`` to their reset values as well.

ROM register access
-------------------

``MISR_POLY``, ``ROM_SEL`` and every ``ROM_EXP`` address are run-changing, so
a write to them is refused while busy, including a write to a ``ROM_EXP``
entry past the build's ROM count. ``ROM_SEL`` bits at or above ``NUM_ROM``
read 0 and ignore writes.

Transparent runs
================

A transparent run tests memories that hold live data and leaves every word
with the value it held when the run started. It is selected by
``MODE.transparent`` = 1 and works with every program source except the ROM
test: the built-in transparent March C- (``MODE.src`` = 1, ``MODE.alg`` = 4)
or a loaded program that keeps the program rules below. The option
``HAS_TRANSPARENT`` removes it.

Data
----

In a transparent run the data of an operation is relative to the content
c(a) that word a held when the run started. B(a) is the background word of
the operation at address a, as given in `Backgrounds`_ with ``pol`` = 0,
within the instance width. The mask of an operation is m = 0 for ``pol`` = 0
and m = ~B(a) (inverted within the width) for ``pol`` = 1.

.. list-table::
   :header-rows: 1

   * - ``pol``
     - Value written or read back
     - Solid background
   * - 0
     - c(a)
     - c(a)
   * - 1
     - c(a) XOR ~B(a)
     - ~c(a)

Each wrapper holds a content register K. Every read, compare or ignored,
loads K with the read data XOR the read's own mask. Every write stores K XOR
the write's own mask. The program rules make every read's polarity match the
memory state, so K holds c(a) whenever a write uses it, and a pair of
elements that writes ``pol`` 1 and then ``pol`` 0 returns the word to c(a)
for any background.

Passes
------

Every group runs the program twice, first the prediction pass and then the
test pass. Both execute the same instructions with the same loops,
backgrounds and LFSR words. The memory state s is 0 when a pass starts.

* **Prediction pass.** Only the compare reads (kind 1) of each element are
  issued, in operation order at each address. Writes, ignored reads, idle
  operations and PAUSE issue no slot, and an element without a compare read
  issues no slot at all. Each compare read steps the instance's prediction
  signature with the read data XOR its mask. The memory is not written.
* **Test pass.** It starts the way a group starts, with the program counter
  at the entry point, an empty loop stack, the LFSR at its seed and the step
  count at 0, and issues the whole program. Each compare read steps the test
  signature with the raw read data. Before a write whose previous non-idle
  operation in the element (at the same address) is a read, G idle slots are
  issued, after any idle operations of the element. No other idle slot is
  added, so every operation at one address ends before the first operation
  at the next address, in every wrapper of the group alike.
* **Check.** After the test pass each member wrapper compares its two
  signatures, lane by lane. Every test pass that ends at its END is followed
  by the check slot, also one that issued no slot. A difference in any lane
  sets the instance's ``INST_FAIL`` bit and counts one in ``FAIL_COUNT``,
  and ``STATUS.fail`` is set at the end of the run as usual. Reads never set
  ``INST_FAIL`` directly in a transparent run.

A transparent run logs no fail record, counts nothing in the log counters,
raises no hold and gives the redundancy analysis no input. ``RA_STATUS.valid``
stays 0 after it and the verdicts read "not run". ``STEPS`` counts the
instructions of both passes of every group. Groups are formed as for any run,
and each group runs both passes before the next group starts.

The slot of a transparent run carries its pass in ``tmode`` (see
`Slot pipeline and latencies`_): 1 in the prediction pass, 2 in the test
pass, 3 on the idle slot that ends a test pass and asks for the check, and 4
on the idle slot that ends an aborted test pass without a check. Other runs
carry 0.

Turnaround
----------

A write in the test pass uses K, so it must wait for the data of the read
before it. The read data of a slot issued in cycle t arrives at every
wrapper in cycle t + ``FABRIC_LAT`` + 6 and is in K from t + ``FABRIC_LAT`` +
7. The stimulus of a write issued in cycle t' is formed in cycle
t' + ``FABRIC_LAT`` + 5 - ``read_lat``. The turnaround is therefore
G = R + 1, where R is the largest read latency of the build's instances, and
all wrappers of a group see the same slots.

.. list-table::
   :header-rows: 1

   * - Build
     - R
     - G
   * - default
     - 3
     - 4
   * - max
     - 3
     - 4
   * - pnr
     - 1
     - 2
   * - lean
     - option off
     -

Signatures
----------

An instance of width w has ceil(w / 32) lanes (one for 8 bits, five for 144
bits). Lane k covers data bits 32k + 31 to 32k, bits at or above the width
taken as 0. Each lane has a prediction signature and a test signature, each
a 32-bit MISR stepped once per compare read by

``m = ((m << 1) ^ (m[31] ? 0x04C11DB7 : 0)) ^ d``

where d is the lane of the read value ANDed with the byte compare mask
(``BYTE_MASK`` bit j covers bits 8j + 7 to 8j). The prediction pass uses the
read data XOR the read's mask, the test pass the raw read data. A word wider
than 32 bits keeps one MISR per lane because an XOR fold of the lanes
cancels an error that inverts a whole 64-bit or 128-bit word.

A transparent run carries one clear slot, its first slot. Its test passes
and later groups carry none. Every signature is set to 0xFFFFFFFF by a core
reset and by the clear slot of every run (memory runs of any mode, error 6
included, every instance, member or not), so a run that is not transparent
leaves the seed. Lanes past the instance width read 0.

Program rules
-------------

The sequencer tracks s from the instructions alone and checks these rules
on every instruction it executes in the prediction pass. The first rule
broken ends the run with its error code before the test pass begins, so
nothing has been written and the memory is unchanged.

.. list-table::
   :header-rows: 1

   * - Code
     - Rule
   * - 7
     - In an ELEMENT, the first operation in index order whose kind is not
       idle is a read (kind 1 or 2). An element of idle operations only
       passes.
   * - 8
     - In an ELEMENT, every read (kind 1 or 2) has ``pol`` equal to s, where
       each write sets s to its ``pol`` in operation order. After the
       element s keeps the value of its last write.
   * - 9
     - s is 0 at every BG_BEGIN, BG_END, REP_BEGIN, REP_END and END.

PAUSE is allowed with either value of s. The instruction that breaks a rule
is not executed and is not counted in ``STEPS``. The rule errors come after
the causes listed in `Errors`_ (step budget first, stack underflow last), and
an ELEMENT that breaks rule 7 reports 7. Since the test pass replays exactly the
instruction stream that the prediction pass finished, with its own step
count from 0, no error of any code can arise in a test pass.

The built-in set (``MODE.src`` = 0) and the built-in algorithms 0 to 3 begin
with an element that writes, so a transparent run of them ends with error 7
before any write.

Built-in transparent March C-
-----------------------------

``MODE.alg`` = 4 runs ⇑(r c, w ~c) ⇑(r ~c, w c) ⇓(r c, w ~c) ⇓(r ~c, w c)
⇕(r c). These are ROM entries 1 to 6, March C- without its first element,
so ``PC`` and the tag program counter show entries 1 to 6. A run that is not
transparent with ``alg`` = 4 runs the same entries as a normal run.
``alg`` = 5 to 7 are reserved, and a run with them ends with error 4 at its
first fetch.

START and its refusals
----------------------

A START that is refused changes nothing except ``START_ERR``, and its write
is answered with an error (``o_pslverr`` on APB, ``error`` in the REGACC
response). The causes are checked in this order:

.. list-table::
   :header-rows: 1

   * - Cause
     - ``START_ERR``
   * - A run, the chain or the fuse controller is busy (see
       `Start and end`_), ``MODE.src`` = 3 in a build without ROM test, or
       ``CTRL`` carries more than one command
     - unchanged
   * - ``MODE.transparent`` with ``MODE.src`` = 3 (ROM run)
     - 0xC
   * - ``MODE.transparent`` with ``MODE.stop_en`` (stop mode)
     - 0xA
   * - ``MODE.transparent`` with ``MODE.retest`` (repair and retest)
     - 0xB

An accepted START clears ``START_ERR`` to 0. ``MODE.stop_en`` reads 0
without diagnostics and ``MODE.retest`` reads 0 without repair, so those
causes cannot arise there.

ABORT
-----

* **Before the test pass of a group** (in its prediction pass, between the
  passes, or while groups change). The ABORT acts as in any run: issue stops
  at once and the run ends aborted. The group has written nothing, and
  earlier groups have finished both passes.
* **In the test pass.** The ABORT is held until s is 0 at an instruction
  boundary. If no element is being issued and s is 0, it takes effect at
  once. Otherwise the sequencer goes on executing the program and it takes
  effect at the end of the first element after which s is 0. While an ABORT
  is held, a PAUSE ends at once and issues no further idle slot, because a
  pause restores nothing. Issue then stops, the close slot (``tmode`` 4)
  goes out, and the run ends with ``aborted`` = 1 and the memory back at its
  start content. The group's signatures are not compared, so its
  ``INST_FAIL`` bits stay 0, and later groups are not run. ``PC`` then shows
  the entry of the element after which the ABORT took effect, or of the
  instruction at which it took effect at once.
* **After the END of a test pass.** The END of a test pass takes effect in
  the cycle in which the last slot of its last element leaves the sequencer.
  An ABORT accepted in that cycle or later acts as between groups. The check
  slot of that pass is still issued, so the group's signatures are compared,
  and the run ends with ``aborted`` = 1.
* A second ABORT while one is held changes nothing.

Loops need s = 0 at their boundaries, so a held ABORT waits at most for the
rest of the current element, the program's longest straight run of elements
that leave s = 1, and one more element. For transparent March C- this is
two elements: ``done`` rises at most 2 x (2 + G) x L + 64 cycles after the
ABORT is accepted, L being the largest depth in the group.

Core reset and lost content
---------------------------

A core reset in the middle of a test pass can leave words inverted or half
written. Each instance therefore has a content-lost bit (``TSTATE[i]`` bit 0).
The instances of a group are marked from the cycle in which the first slot
of the group's test pass reaches them (t + ``FABRIC_LAT``) until the check or
close slot of that pass has passed the wrapper's stimulus stage
(t + ``FABRIC_LAT`` + 6 - ``read_lat``), after the pass's last write. A core
reset (``i_rst_n`` low) while an instance is marked sets its content-lost
bit. The bit is kept through ``i_rst_n``, cleared by ``i_por_n`` (also when
``i_por_n`` falls during a test pass) and cleared by writing 1 to
``TSTATE[i]`` bit 0. A core reset in the prediction pass, or outside a
transparent run, leaves it unchanged.

A system that finds the bit set must treat the content of that memory as
lost: it reinitializes the memory or restores it from another copy before
using it again, and then clears the bit.

ECC and byte write instances
----------------------------

* **ECC instances** keep ``o_mem_ecc_bypass`` at 0 for the whole of a
  transparent run, so reads return corrected data and writes store fresh
  check bits. The run restores the corrected value of every word (a
  correctable error present at the start is removed), and compares corrected
  data, so a fault that flips a single bit of a word is corrected by the
  memory and is not detected.
* **Byte write instances** write only the bytes selected in ``BYTE_MASK``, as
  in every test. The other bytes are never written and keep c. On every
  instance only the selected bytes enter the two signatures, so a byte left
  out of ``BYTE_MASK`` is neither compared nor, on a byte write instance,
  written.

Detection against March C-
--------------------------

Transparent March C- has the four March elements of March C- and its final
read, but no initializing write, and it compares by signature. The classes of
fault that March C- detects and transparent March C- can miss are:

* single-bit faults of an ECC instance, which the memory corrects (see above);
* write disturb faults (a write of the value a cell already holds flips it).
  Every write of transparent March C- inverts the word it writes, so the run
  never writes a word with the value it holds. March C- sensitizes these
  faults only through its initializing write;
* faults that need two cells to hold a given pair of values, such as a
  coupling fault whose victim must hold one value while its aggressor makes
  one transition. The run makes only the transitions that c allows, so it
  detects such a fault for some start contents and not for others. Stuck-at
  and transition faults are detected, because every cell is read in both
  polarities;
* a fault whose effects on the prediction and the test signatures cancel,
  which a 32-bit MISR per lane leaves with a chance of about 2^-32.

Cycle budget
------------

Inside an element one slot is issued every cycle. In the test pass each read
followed by a write at the same address adds G idle slots, and no other idle
slot is added between addresses. The turnaround slots have kind 3, carry the
element's fields and never carry ``first`` or ``advance``. In the prediction
pass each ELEMENT without a compare read and each PAUSE may add one more idle
slot between elements. Transparent March C- on a group whose deepest instance
has N words takes at most (5 + 9 + 4G) x N + 128 cycles of ``RUN_CYCLES``
(123,008 for N = 4,096 with G = 4), and four instances of different depths in
one group take at most the deepest one's time plus 128 cycles.

Register words
--------------

Each instance i has 16 words at 0x200 + 16i. They are read through the same
registered request fan-out and return tree as ``FAIL_COUNT``, so a read
returns the value of cycle s + 1 + ``FABRIC_LAT`` and a write to ``TSTATE``
takes effect in that cycle. Words of instances at or above ``NUM_INST`` and
the unused words of a block read 0. A write to a ``SIG_PRED`` or ``SIG_TEST``
word is refused at every instance, as a write to a read-only register. A
write to any other word of the block is accepted, and past ``NUM_INST`` or on
an unused word it changes nothing. Without ``HAS_TRANSPARENT`` the range
0x200 to 0x3FF is unmapped.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Access
     - Reset
     - Contents
   * - 0x200 + 16i + k, k = 0 to 4
     - ``SIG_PRED[i][k]``
     - RO
     - 0xFFFFFFFF, 0 past the width
     - Prediction signature of lane k
   * - 0x208 + 16i + k, k = 0 to 4
     - ``SIG_TEST[i][k]``
     - RO
     - 0xFFFFFFFF, 0 past the width
     - Test signature of lane k
   * - 0x20F + 16i
     - ``TSTATE[i]``
     - RW1C
     - 0 at ``i_por_n``, kept through ``i_rst_n``
     - [0] content lost. Write 1 to clear, at any time.

Requests that meet in a transparent run
---------------------------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ABORT in the prediction pass, between passes or between groups
     - As ABORT while busy in `Requests that meet`_.
   * - ABORT in the test pass
     - Held as above, then ``done`` = 1, ``aborted`` = 1, memory restored.
   * - ABORT and a rule error in the same cycle
     - The abort is taken, ``aborted`` = 1 and no error is reported, as for
       any error.
   * - Write of 1 to ``TSTATE[i]`` while busy
     - Performed. The bit can only be set by a core reset, so nothing in the
       run is affected.
   * - Signature read while busy
     - Live value of the cycle given above. The order against the run is
       free.

Interrupts and status outputs
=============================

``IRQ_STATUS`` bits are set by events and cleared by writing 1. A bit reads 1
from the cycle after its set event. A set event wins over a clearing write
performed in its own cycle, the cycle before the bit first reads 1, and a
clear performed from the cycle in which the bit reads 1 clears it.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set when
   * - 0 done
     - A run ends, whatever its outcome
   * - 1 error
     - A run ends with an error
   * - 2 stopped
     - ``STATUS.stopped`` rises
   * - 3 fuse
     - A fuse command or a power-on load ends

``o_irq`` is high while ``IRQ_STATUS & IRQ_EN`` is not 0. It is a function of
registers only. ``o_busy``, ``o_done``, ``o_fail`` and ``o_repair_valid``
follow their ``STATUS`` bits.

Errors
======

An error stops issue at the erroring instruction. Slots already issued
complete, then the run ends with ``done`` = 1, ``error`` = 1 and the code.
Remaining groups are not run. An error does not hang a run.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0
     - none
     -
   * - 1
     - illegal opcode
     - Opcode 0x7 to 0xF, element mode 3, or BG_BEGIN with an empty mask
   * - 2
     - stack overflow
     - A fifth nested BG_BEGIN or REP_BEGIN
   * - 3
     - stack underflow
     - BG_END or REP_END with an empty stack or the other kind on top
   * - 4
     - program counter range
     - Fetch at entry 64 of the store, or past the built-in program
   * - 5
     - step budget
     - Instruction number ``STEP_BUDGET`` + 1 of a group
   * - 6
     - no instance
     - START with ``INST_SEL`` = 0 (or ``ROM_SEL`` = 0 for a ROM run). The
       run ends at once.
   * - 7
     - transparent, first operation
     - An element of a transparent run does not begin with a read
   * - 8
     - transparent, read polarity
     - A read of a transparent run differs in ``pol`` from the memory state
   * - 9
     - transparent, state
     - The memory state is not 0 at a loop boundary or END
   * - 0xA, 0xB, 0xC
     - refused START
     - Only in ``START_ERR``: a transparent START with stop mode, repair and
       retest, or a ROM run

When one instruction meets several causes, the first in this order is
reported: step budget, program counter range, illegal opcode, stack overflow,
stack underflow. The budget comes first because the instruction is never
executed. When an accepted ABORT reaches the sequencer in the cycle in which
an instruction would raise an error, the abort is taken, ``aborted`` = 1 and
no error is reported. An ABORT accepted later, while the run drains after
errors 1 to 5 or 7 to 9, sets ``aborted`` = 1 and keeps the error and its
code. It never delays ``done``.

A run with error 6 always ends with ``aborted`` = 0. An ABORT accepted while
such a run is busy changes nothing, so ``RA_STATUS.valid``, which such a run
raises unless it is transparent, stays 1.

Resets in mid-operation
=======================

* **Core reset during a run**, including a retention pause or a stop. The run
  ends at once without ``done``, the selected instances return to
  functional mode, and registers return to reset values. Memory contents are
  unknown to the test. Applied repair is kept. In the test pass of a
  transparent run the content-lost bits are set as given in
  `Core reset and lost content`_.
* **Core reset during fuse programming.** The pulse in progress ends at once.
  The segment has no commit word, so the next load skips it. A header left
  partial needs RECOVER before the next PROGRAM. A commit word left partial
  also needs RECOVER, which completes the segment. The chain is cleared as
  below, and the applied repair is unchanged.
* **Core reset during a chain operation** (a host command, the retest
  hand-over, or a rotation of a load or of PROGRAM, running or paused). A
  rotation stops at once and every chain segment is cleared. ``CHAIN_STATUS``,
  ``CHAIN_INST`` and the window return to 0. The applied repair is unchanged,
  except that an UPDATE that had already reached the wrappers has changed all
  instances, never only some. UPDATE is then refused until a CAPTURE, or a
  load that ends with an update, sets ``CHAIN_STATUS.valid`` again.
* **Core reset during a load.** The chain is cleared as above, and the
  applied repair is unchanged because a load applies only at its end.
* **Core reset or ``i_por_n`` during a power-on load.** The load restarts once
  core reset is released, because the pending flag stays set.
* **TAP reset during a chain operation, a load or PROGRAM.** The operation
  runs in the core domain and completes as if no reset had come. Only the
  response of a REGACC request still in the handshake is affected, as the
  bridge table below describes.

Bridge
------

.. list-table::
   :header-rows: 1

   * - Case
     - Behavior
     - Response seen at the next capture
   * - Both sides reset together
     - ``i_trst_n`` takes the request to 0 at once, with or without TCK, and
       the core side resets its acknowledge to 0, so no request is seen and
       none is performed. The resets can end in either order.
     - ``done`` = 0, ``met_reset`` = 1
   * - Core reset alone
     - The core side comes out with acknowledge 0 and marks itself fresh. A
       request already high when it first looks is acknowledged without being
       performed, because it may have been performed before the reset. Fresh
       clears when the request is seen low.
     - ``done`` = 1, ``met_reset`` = 1, ``error`` = 1, ``rdata`` = 0
   * - TAP reset alone (``i_trst_n`` or Test-Logic-Reset)
     - The TCK side drops the request, at once for ``i_trst_n`` and at the
       next rising TCK edge for Test-Logic-Reset. The held command keeps its
       value, so a core that has already seen the request performs exactly
       the command sent, and only once. A command taken at Update-DR whose
       request has not yet risen is not performed. The TCK side waits for
       acknowledge low before launching again (``pending`` = 1 meanwhile).
       A core access already begun completes once, and the core raises no
       acknowledge when the request is already low. A running test is not
       disturbed.
     - ``done`` = 0, ``met_reset`` = 1. The response of the interrupted
       request is lost.
   * - Core in reset at Update-DR
     - Nothing is launched.
     - ``done`` = 1, ``core_reset`` = 1, ``error`` = 1, ``rdata`` = 0
   * - Core reset while a request is pending
     - The TCK side ends the command at once instead of waiting for the whole
       reset. ``met_reset`` is set only if the request had already been
       raised.
     - ``done`` = 1, ``core_reset`` = 1, ``error`` = 1, ``rdata`` = 0
   * - TAP reset, then a new request while the core still performs the old
       one
     - The core finishes the old access without acknowledging it, then sees
       the request low and starts the new one.
     - The new request's response

A capture taken while the core is in reset also shows ``core_reset`` = 1, in
addition to the response given in the table. A request is therefore performed
at most once, and a request that met a reset says so. A host that sees ``met_reset`` reads the register again to learn
whether a write took effect.

TAP asynchronous reset
----------------------

With TCK stopped in any state, a low pulse on ``i_trst_n`` of any length puts
the controller in Test-Logic-Reset, the IR at IDCODE and ``o_tdo_en`` low
before the next TCK edge. It also takes the bridge request low, which the core
sees through its synchronizer while TCK is still stopped. The first TCK edge
after release already moves the controller according to TMS, so TMS = 0, 1,
0, 0 after release reaches Shift-DR with IDCODE selected.

The same holds from power-up. With ``i_trst_n`` low and TCK held still
through the core resets, the core leaves reset with the request level known
at 0 and performs nothing. Once TCK starts, the first REGACC access is
performed normally.

Requests that meet
==================

The pairs of requests that can meet on one register or resource, with its
outcome. "Busy" means ``STATUS.busy``.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - TAP and APB access the same register in the same cycle
     - Served R cycles apart, the one not served last first (TAP first after
       reset). The second is performed after the first has taken effect and
       sees it. Which one wins a write is therefore set by the arbiter, and
       software must not rely on it.
   * - START, ``CHAIN_CTRL`` or ``FUSE_CMD`` from one host while such a
       command from the other is in flight (for example a TAP ``FUSE_CMD``
       LOAD served in cycle c and an APB START waiting)
     - Performed in the order served. The second is served in c + R at the
       earliest and judged in c + R + 2, when every owner sees the busy state
       that the first raised, so it meets the first as the rows below state
       (here the START is refused). The first command is never undone.
   * - TAP and APB load microcode at the same time
     - The holding registers and ``UCODE_ADDR`` are shared, so interleaved
       loads corrupt each other. The order is free and the result undefined
       for the store entries written.
   * - Run-changing write while busy
     - Refused, nothing changes, the run continues.
   * - Other writes while busy (``IRQ_EN``, ``IRQ_STATUS``, ``CHAIN_INST``,
       ``CHAIN_WORD*``, fuse timing registers, ``FUSE_ADDR``)
     - Performed. None of them affects the running test.
   * - START while busy (including stopped)
     - Refused.
   * - START while the fuse controller is busy (including the power-on load)
     - Refused.
   * - START performed in the cycle in which ``done`` rises
     - Accepted, because ``busy`` reads 0 from that cycle.
   * - START accepted within ``NUM_INST`` + 2 cycles after an ``INST_SEL``
       or ``TOGGLE_BUDGET`` write is accepted
     - Accepted. The run uses the new values and waits for the group.
   * - ABORT while busy and not stopped
     - Issue stops at once. For an ABORT served in cycle s, and so accepted
       in s + 3, the slot that leaves the sequencer in cycle s + 3 is the
       last one issued, and no slot leaves in s + 4 or later. That slot
       completes like the slots in flight, so its access is made on
       ``o_mem_*`` in cycle s + 3 + ``FABRIC_LAT`` + 6 - ``read_lat`` and its
       fails count in ``FAIL_COUNT`` and ``INST_FAIL``. Pending fail records
       are discarded, then ``done`` = 1 and ``aborted`` = 1. The next START
       runs like the first run after reset, with the same results and
       ``RUN_CYCLES``.
   * - ABORT while stopped
     - As above. Records already in the log stay readable until the next
       START.
   * - ABORT while idle
     - No effect, no error.
   * - ABORT performed in the cycle in which ``done`` rises
     - No effect. The run ends normally.
   * - ABORT served right after START
     - Accepted. The run ends with ``done`` = 1 and ``aborted`` = 1. The
       START has already cleared every result register, ``FAIL_COUNT``
       included, so none of them shows the previous run.
   * - ABORT and an error in the same cycle
     - The abort is taken, ``aborted`` = 1 and no error is reported.
   * - ABORT while a run drains after errors 1 to 5 or 7 to 9
     - ``aborted`` = 1, the error and its code are kept. ``done`` is never
       delayed by the ABORT.
   * - ABORT while a run with ``INST_SEL`` = 0 (or ``ROM_SEL`` = 0) is busy
     - Accepted, no effect. The run ends with error 6 and ``aborted`` = 0.
   * - RESUME when not stopped (idle, running, or still draining toward a
       stop)
     - Refused.
   * - RESUME from one host while the other reads the log
     - Served in arbiter order. Records read after RESUME are gone, so
       software reads the log before it resumes.
   * - Log read performed (cycle s + 2) in the cycle in which a record
       is written
     - The read sees the log before the write (old ``LOG_COUNT`` and
       ``LOG_TOTAL``, the new record reads 0). Held records never change
       during a run.
   * - ``FAIL_COUNT``, ``RUN_CYCLES``, ``STEPS``, ``PC`` read while busy
     - Live values of the cycles given in `Register access`_. The order
       against the run is free.
   * - Microcode written while busy
     - Refused. The store is unchanged.
   * - Verdict read while the search runs
     - Not yet finished instances read "not run".
   * - START while the previous run's search still runs
     - Accepted. The old search is dropped.
   * - Fuse command while busy, or START while a fuse command runs
     - Refused.
   * - Power-on load during a run
     - Cannot happen. The load starts only as core reset ends, and a run
       cannot start while the load runs.
   * - Chain command while busy, while the fuse controller is busy (also
       while its rotation is paused), or while the chain is busy
     - Refused.
   * - START or fuse command while the chain is busy, including a step of
       the retest hand-over that finishes after ``done``
     - Refused.
   * - SHIFT, REPLACE, START or fuse command served right behind a CAPTURE
       or UPDATE that was served in cycle s
     - The CAPTURE or UPDATE keeps the chain busy in cycles s + 3 to s + 6,
       and the next access is performed in s + R + 2 at the earliest, so a
       SHIFT or REPLACE is accepted and acts on the captured or updated
       chain. A START or fuse command is judged against the chain of the
       cycle after it is served. Served in s + R, which only the other host
       can reach, it is refused. Served later, as every access of the same
       host is (s + R + 2 over APB), it is accepted.
   * - PROGRAM while ``RA_STATUS.valid`` is 0
     - Refused.
   * - CAPTURE while ``RA_STATUS.valid`` is 0 (search still running, after
       an aborted run, after core reset)
     - Accepted. Every instance takes its applied word.
   * - UPDATE while ``CHAIN_STATUS.valid`` is 0 (after core reset, after a
       blank or corrupt load)
     - Refused.
   * - ``CHAIN_INST`` or ``CHAIN_WORD*`` written while SHIFT or REPLACE runs
     - Refused. At any other time the write is performed and clears
       ``CHAIN_STATUS.window``.
   * - ``CHAIN_WORD*`` read while SHIFT runs
     - Returns the old or the new window, because SHIFT writes all three
       words in one cycle.
   * - ABORT during the retest hand-over
     - No capture or update is given after the cycle in which the ABORT is
       accepted, and one given in or before that cycle completes. See
       `Retest`_.
   * - LOAD while the search of the last run still runs
     - Performed. The search result is not affected.
   * - ``IRQ_STATUS`` clear performed in the cycle before the bit first
       reads 1
     - The bit stays set.
   * - APB transfer when core reset falls on it
     - An access phase already open when ``i_rst_n`` falls is held with
       ``o_pready`` low, then completed with ``o_pslverr``. It was performed
       if the reset fell after its cycle s + 2, and not otherwise. One that
       opens inside the reset, or is open when ``i_por_n`` falls, is
       performed after it.
   * - Access in the first cycle after ``i_rst_n`` ends
     - The reset synchronizer holds the core in reset for two more cycles.
       An APB transfer that starts in those cycles waits with ``o_pready``
       low and is then served against reset values. A TAP request that was
       already high gets ``met_reset`` and is not performed. Applied repair
       is unchanged, and ``CHAIN_STATUS`` reads 0.
   * - Access in the first cycle after ``i_por_n`` ends
     - As for ``i_rst_n``. The power-on load starts in that cycle, so
       ``STATUS.fuse_busy`` reads 1 and START, chain and fuse commands are
       refused until it ends.
   * - Access in the first TCK cycle after ``i_trst_n`` ends
     - The controller is in Test-Logic-Reset with IDCODE selected and follows
       TMS from the first edge. A REGACC command needs an IR scan and a DR
       scan first, so its Update-DR comes long after the bridge handshake
       state has left reset at the second edge. The first REGACC capture
       shows ``done`` = 0, ``met_reset`` = 1. A REGACC launch is performed
       normally once no acknowledge is outstanding.
