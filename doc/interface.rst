Shikoku-PSN interface specification
====================================

Shikoku-PSN is one synchronous block on one clock, ``clk`` (64 MHz). A
16-bit test bus runs from the test-bus pins through eight scan nodes, one per
logic core, and back to the pins. Three March controllers test eight SRAMs
each through per-memory collars. Each controller feeds a fault FIFO, which
serves redundancy analysis or a fail log. A repair chain runs through the 24
collars' shadow repair registers, and a fuse manager loads and programs it from
a 1,024-bit OTP. An in-system sequencer replays the tester's stream from system
memory over AXI4, and APB4 registers give software its view. The TAP and the
sequencer configure everything through one setup network. A logic BIST unit
retests the cores with pseudo-random patterns, and a test-access lock keeps
the TAP shut on a field device until the tester proves that it holds the
device's key.

This document is what is seen at the ports, in the setup network and in the
registers. It is written so that the block can be verified from it alone.
Where it and the RTL disagree, this document decides.

We number bits LSB first and words from 0. "Cycle" always means a ``clk``
cycle. A signal "in cycle t" is its value between the rising edges that start
and end cycle t, and a register loaded "at the end of cycle t" shows its new
value in cycle t+1.

Parameters and build options
----------------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``IST_EN``
     - 1
     - 0 removes the in-system sequencer. The AXI outputs are then idle, and
       a start reports the lock error.
   * - ``BIRA_EN``
     - 1
     - 0 removes redundancy analysis. The fault FIFOs remain as fail logs.
   * - ``COMPARE_EN``
     - 1
     - 0 removes the compare logic from every node. The compare field then
       reads back 0 and every node runs with compare off.
   * - ``PIPE_STAGES``
     - 0
     - Retiming registers between consecutive nodes (0 to 2).
   * - ``FIFO_DEPTH``
     - 8
     - Records per fault FIFO (2 to 15).
   * - ``LBIST_EN``
     - 1
     - 0 removes the logic BIST and its core port multiplexers. Its three
       slots stay in the setup network and never open.
   * - ``AUTH_EN``
     - 1
     - 0 removes the test-access lock. The TAP is then always open.
   * - ``FBM_EN``
     - 1
     - 0 removes the fail-bitmap upload. Failing reads then give fault
       records only, and its two slots stay in the setup network and never
       open.
   * - ``SCHED_EN``
     - 1
     - 0 removes the power-budgeted scheduler. Every start then runs at
       once, and its two slots stay in the setup network and never open.
   * - ``BUS_SEGMENTS``
     - 2
     - Bus segments, 1 or 2. 1 builds the single bus of release 1.1 (see
       Bus segments).
   * - ``IDCODE``
     - ``32'h1535_0001``
     - The TAP's IDCODE value. The integrator sets the manufacturer field.
   * - ``MEM_TABLE``
     - default table
     - The memory table (below).

``IST_EN``, ``BIRA_EN`` and ``COMPARE_EN`` read back in the global segment,
and every option reads back in the ``BUILD`` register. Each combination of
the eight options is a supported build.

Memory table
~~~~~~~~~~~~

Each memory has a row count, a column-mux factor, a data width and a largest
read latency. Memory ``m`` belongs to controller ``m / 8`` and is slot
``m % 8`` of that controller. All memories of a controller share its column-mux
factor.

.. list-table:: Default table
   :header-rows: 1

   * - Memories
     - Words x bits
     - Column mux
     - Row bits
     - I/O bits
     - Largest read latency
     - Shadow bits
   * - 0 to 7
     - 16K x 64
     - 8
     - 11
     - 6
     - 1
     - 38
   * - 8 to 15
     - 4K x 64
     - 4
     - 10
     - 6
     - 1
     - 36
   * - 16 to 23
     - 1K x 32
     - 4
     - 8
     - 5
     - 1
     - 30

The testbench also uses a small table (``MEM_TABLE_SMALL`` in the package).

.. list-table:: Small table
   :header-rows: 1

   * - Memories
     - Words x bits
     - Column mux
     - Row bits
     - I/O bits
     - Largest read latency
     - Shadow bits
   * - 0 to 3
     - 64 x 16
     - 4
     - 4
     - 4
     - 1
     - 20
   * - 4, 5
     - 32 x 16
     - 4
     - 3
     - 4
     - 2
     - 18
   * - 6, 7
     - 128 x 8
     - 4
     - 5
     - 3
     - 2
     - 20
   * - 8 to 11
     - 32 x 8
     - 2
     - 4
     - 3
     - 1
     - 18
   * - 12 to 15
     - 32 x 8
     - 2
     - 4
     - 3
     - 2
     - 18
   * - 16 to 23
     - 32 x 32
     - 4
     - 3
     - 5
     - 1
     - 20

The I/O bits of a memory are ``ceil(log2(width))``. Its shadow register has
``4 + 2 * row bits + 2 * I/O bits`` bits. The repair chain is 832 bits long
with the default table and 460 bits with the small one.

Ports
-----

All inputs are sampled and all outputs change on the rising edge of ``clk``,
except the TAP pins, which are asynchronous, and ``o_tdo`` and ``o_tdo_en``,
which are described under the TAP. Outputs of memory arrays that a memory does
not use (address, data, row and I/O bits above its own widths) are driven 0,
and such inputs are ignored.

Clock and resets
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - The only clock, 64 MHz.
   * - ``i_rst_n``
     - in
     - 1
     - System reset, active low, synchronous to ``clk``.
   * - ``i_trst_n``
     - in
     - 1
     - TAP reset, active low, asynchronous. It is synchronized inside.

TAP
~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_tck``
     - in
     - 1
     - Test clock, at most ``clk`` / 4.
   * - ``i_tms``
     - in
     - 1
     - Test mode select.
   * - ``i_tdi``
     - in
     - 1
     - Test data in.
   * - ``o_tdo``
     - out
     - 1
     - Test data out.
   * - ``o_tdo_en``
     - out
     - 1
     - High while ``o_tdo`` carries data (Shift-IR and Shift-DR).

Test bus
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_tbus_data``
     - in
     - 16
     - Bus word from the tester.
   * - ``i_tbus_valid``
     - in
     - 1
     - The word is valid. A cycle with valid low is a gap.
   * - ``o_tbus_data``
     - out
     - 16
     - Returned bus word.
   * - ``o_tbus_valid``
     - out
     - 1
     - The returned word is valid.
   * - ``i_tbus1_data``
     - in
     - 16
     - Bus word from the tester for segment 1 (pin pair 1).
   * - ``i_tbus1_valid``
     - in
     - 1
     - The word on pin pair 1 is valid.
   * - ``o_tbus1_data``
     - out
     - 16
     - Word returned by segment 1.
   * - ``o_tbus1_valid``
     - out
     - 1
     - The word returned by segment 1 is valid.

The first four ports are pin pair 0 and the last four pin pair 1. Pin pair 1
is used in parallel mode only (see Bus segments). An integration that ties its
inputs to 0 and leaves its outputs open can use serial mode only.

Cores
~~~~~

Each port is an array of eight, one entry per node and core.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_core_scan_in[n]``
     - out
     - 16
     - Scan-in bit per channel. Meaningful only while ``o_core_shift_en[n]``
       is high. Channels at or above ``C`` get 0.
   * - ``o_core_scan_en[n]``
     - out
     - 1
     - Scan enable of the core's flops.
   * - ``o_core_shift_en[n]``
     - out
     - 1
     - The core's chains shift on the rising edge at the end of a cycle in
       which this is high.
   * - ``o_core_capture_req[n]``
     - out
     - 1
     - Capture request to the core's clock controller.
   * - ``i_core_scan_out[n]``
     - in
     - 16
     - The last bit of each chain.
   * - ``i_core_capture_ack[n]``
     - in
     - 1
     - Capture acknowledge from the clock controller.

Each core's outputs come from its node, or from the logic BIST while a run
owns the core (see Logic BIST).

Memories
~~~~~~~~

Each port is an array of 24, one entry per memory. The macro's read data goes
to the system directly outside the block, and to the collar through
``i_mem_rdata``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_sys_ce[m]``
     - in
     - 1
     - System access request.
   * - ``i_sys_we[m]``
     - in
     - 1
     - System write (1) or read (0).
   * - ``i_sys_addr[m]``
     - in
     - 14
     - System word address.
   * - ``i_sys_wdata[m]``
     - in
     - 64
     - System write data.
   * - ``o_mem_ready[m]``
     - out
     - 1
     - The system may use the memory in this cycle.
   * - ``o_mem_ce[m]``
     - out
     - 1
     - Macro access enable.
   * - ``o_mem_we[m]``
     - out
     - 1
     - Macro write enable.
   * - ``o_mem_addr[m]``
     - out
     - 14
     - Macro word address, ``{row, column}``.
   * - ``o_mem_wdata[m]``
     - out
     - 64
     - Macro write data.
   * - ``i_mem_rdata[m]``
     - in
     - 64
     - Macro read data.
   * - ``o_mem_row_en[m]``
     - out
     - 2
     - Spare row 0 and 1 enables.
   * - ``o_mem_row[m]``
     - out
     - 2 x 11
     - Row replaced by spare row 0 and 1.
   * - ``o_mem_io_en[m]``
     - out
     - 2
     - Spare I/O 0 and 1 enables.
   * - ``o_mem_io[m]``
     - out
     - 2 x 6
     - I/O replaced by spare I/O 0 and 1.

The memory ports are timed for the SG13G2 single-port SRAM macros that the
default table needs, with each macro's clock taken at the block's clock edge
with at most 0.2 ns of transition. A 16K x 64 memory is built from four
8192 x 32 macros two deep, a 4K x 64 memory from two 2048 x 64 macros two
deep, and a 1K x 32 memory from one 1024 x 32 macro. Each memory must meet
the figures below at the block's pins, at the slow corner (1.08 V, 125 C) and
the fast corner (1.32 V). The read data times are the macros' access
times (9.50, 9.13 and 7.39 ns at the slow corner, at least 2.63 ns at the fast
one) with 0.5 ns added for the bank multiplexer where two macros share the
read data, and 0.2 ns for wires elsewhere.

.. list-table:: Read data
   :header-rows: 1

   * - Memories
     - Valid after the clock edge, at most
     - Held after the clock edge, at least
   * - 0 to 7
     - 10.0 ns
     - 2.6 ns
   * - 8 to 15
     - 9.7 ns
     - 2.6 ns
   * - 16 to 23
     - 7.6 ns
     - 2.6 ns

The block drives its outputs so that each memory gets the setup and hold
below. The setup of the enables and the address is the macros' enable setup
(0.97 ns) with 0.3 ns added for the bank decode. The hold times are the
macros' largest over both corners. The repair ports change only in cycles in
which their memory takes no access, and at the edge that starts a reset, which
clears them. They are given no hold, so a system access at that edge may see
either repair.

.. list-table:: Memory inputs
   :header-rows: 1

   * - Outputs
     - Setup before the next edge
     - Hold after the edge
   * - ``o_mem_ce``, ``o_mem_we``
     - 1.3 ns
     - 0.55 ns
   * - ``o_mem_addr``
     - 1.3 ns
     - 1.02 ns
   * - ``o_mem_row_en``, ``o_mem_row``, ``o_mem_io_en``, ``o_mem_io``
     - 1.3 ns
     - none
   * - ``o_mem_wdata``
     - 0.1 ns
     - 1.11 ns

No path runs from ``i_mem_rdata`` to ``o_mem_ce`` or ``o_mem_we`` in a collar
with ``latency2`` clear, because such a collar decides its pauses from
registers (Memory test, Fault records). A collar built for read latency 2
decides a pause from the compare in the same cycle, so a memory with read
latency 2 must show its data within 6.0 ns of the clock edge of cycle
``t + 2``, as a macro with a registered output does.

OTP
~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_otp_req``
     - out
     - 1
     - Request. It is accepted in a cycle in which ``i_otp_ready`` is high.
   * - ``o_otp_we``
     - out
     - 1
     - Program (1) or read (0).
   * - ``o_otp_addr``
     - out
     - 5
     - Word address.
   * - ``o_otp_wdata``
     - out
     - 32
     - Bits to set, for a program request.
   * - ``i_otp_ready``
     - in
     - 1
     - The OTP takes a request.
   * - ``i_otp_rvalid``
     - in
     - 1
     - Read data valid, one cycle.
   * - ``i_otp_rdata``
     - in
     - 32
     - Read data.

Test-access lock
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_auth_enable``
     - in
     - 1
     - Static. 1 locks the TAP after reset, 0 leaves it always open.
   * - ``i_auth_key``
     - in
     - 128
     - Static device key.
   * - ``i_auth_id``
     - in
     - 64
     - Static device identity, readable while locked.
   * - ``o_auth_nonce_req``
     - out
     - 1
     - Request for a nonce from the random source.
   * - ``i_auth_nonce_valid``
     - in
     - 1
     - ``i_auth_nonce`` is valid. The nonce is taken at the end of a cycle in
       which both this and ``o_auth_nonce_req`` are high.
   * - ``i_auth_nonce``
     - in
     - 64
     - Random nonce.

AXI4 manager
~~~~~~~~~~~~

The manager has the AXI4 read and write channels with 32-bit addresses, 32-bit
data and 4-bit IDs: ``o_axi_arvalid``, ``i_axi_arready``, ``o_axi_arid``,
``o_axi_araddr``, ``o_axi_arlen``, ``o_axi_arsize``, ``o_axi_arburst``,
``o_axi_arcache``, ``o_axi_arprot``, ``i_axi_rvalid``, ``o_axi_rready``,
``i_axi_rid``, ``i_axi_rdata``, ``i_axi_rresp``, ``i_axi_rlast``,
``o_axi_awvalid``, ``i_axi_awready``, ``o_axi_awid``, ``o_axi_awaddr``,
``o_axi_awlen``, ``o_axi_awsize``, ``o_axi_awburst``, ``o_axi_awcache``,
``o_axi_awprot``, ``o_axi_wvalid``, ``i_axi_wready``, ``o_axi_wdata``,
``o_axi_wstrb``, ``o_axi_wlast``, ``i_axi_bvalid``, ``o_axi_bready``,
``i_axi_bid`` and ``i_axi_bresp``. Their use is given under the sequencer.

APB4 subordinate and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``, ``i_apb_paddr`` (12),
``i_apb_pwdata`` (32), ``i_apb_pstrb`` (4), ``i_apb_pprot`` (3),
``o_apb_prdata`` (32), ``o_apb_pready`` and ``o_apb_pslverr`` follow APB4.
``o_irq`` is a level interrupt, high while any enabled interrupt status bit is
set.

Resets
------

``i_rst_n`` resets every unit, the TAP included. We count cycles from its
release: cycle 0 is the first cycle in which ``i_rst_n`` is high, so the
rising edge at the end of cycle 0 is the first that samples it high. Every
register still holds its reset value in cycle 0.

A reset can be as short as one cycle. A single rising edge that samples
``i_rst_n`` low leaves every unit in the state that a longer reset leaves, and
the rules of this section then hold from cycle 0 as after any reset. Only the
latency fields of ``BUILD`` differ (see the table below).

When ``i_rst_n`` rises, every SIB is closed, every configuration field holds
its reset value, the pin-bus enable is 0, every shadow register is 0, and the
fuse load starts on its own. Memories are held (``o_mem_ready`` low) until the
load ends. A logic BIST run ends, and the test-access lock takes its state
from ``i_auth_enable``.

Outputs in and after reset
~~~~~~~~~~~~~~~~~~~~~~~~~~

The column "In reset" holds from the first rising edge that samples
``i_rst_n`` low until ``i_rst_n`` rises. Entries marked "any cycle" are gated
by ``i_rst_n`` itself, so they hold in every cycle in which it is low,
including the one before the first edge. The column "From cycle 0" holds from
cycle 0 until the event it names. "The reset configuration" means that the
controller's configuration segment still holds its reset value.

.. list-table::
   :header-rows: 1

   * - Output
     - In reset
     - From cycle 0
   * - ``o_tdo_en``
     - 0
     - 0 until the TAP next enters Shift-IR or Shift-DR
   * - ``o_tdo``
     - 0
     - 0 in every cycle in which ``o_tdo_en`` is 0
   * - ``o_tbus_valid``
     - 0
     - 0 until a word taken after the release returns. No word is taken
       before the TAP sets the pin-bus enable or a sequencer PLAY runs.
   * - ``o_tbus_data``
     - 0
     - 0 in every cycle in which ``o_tbus_valid`` is 0
   * - ``o_tbus1_valid``, ``o_tbus1_data``
     - 0
     - 0 in serial mode, which holds until the bus segment slot sets
       ``parallel``. In parallel mode they follow pin pair 1's return
       register, and the data is 0 in every cycle in which the valid is 0.
   * - ``o_core_scan_in``, ``o_core_scan_en``, ``o_core_shift_en``,
       ``o_core_capture_req`` (every core)
     - 0
     - 0 until an enabled node takes a START word or a logic BIST run
       starts
   * - ``o_mem_ready``
     - 0
     - 0 until the power-on load ends (see Power-on load)
   * - ``o_mem_ce``
     - 0
     - 0 while ``o_mem_ready`` is 0 and no March run is under way.
       ``i_sys_ce`` while ``o_mem_ready`` is 1.
   * - ``o_mem_we``
     - 0
     - 0 in cycle 0. From cycle 1 until ``o_mem_ready`` rises, the write bit
       of the first operation of element 0 in the controller's microcode,
       which is 1 in the reset configuration (the ``w0`` of March C-).
       ``i_sys_we`` while ``o_mem_ready`` is 1.
   * - ``o_mem_addr``, ``o_mem_wdata``
     - 0
     - 0 in the reset configuration until ``o_mem_ready`` rises, then
       ``i_sys_addr`` and ``i_sys_wdata`` while ``o_mem_ready`` is 1
   * - ``o_mem_row_en``, ``o_mem_row``, ``o_mem_io_en``, ``o_mem_io``
     - 0
     - 0 until the load shifts the repair chain. They change only while the
       load shifts it, and when ``o_mem_ready`` rises they hold the memory's
       newest good record, or 0 without one.
   * - ``o_otp_req``
     - 0
     - 0 through cycle 25. The load raises its first read in cycle 26.
   * - ``o_otp_addr``
     - 0
     - 0 until the load raises its second read, then the address of the
       last request raised
   * - ``o_otp_we``, ``o_otp_wdata``
     - 0
     - 0 through the load, which only reads
   * - ``o_auth_nonce_req``
     - 0
     - 0 until a challenge is requested through the TAP's AUTH instruction
   * - ``o_axi_arvalid``, ``o_axi_awvalid``, ``o_axi_wvalid``
     - 0, any cycle
     - 0 until a sequencer run or the diagnosis writer issues a burst
   * - ``o_axi_rready``, ``o_axi_bready``
     - 0, any cycle
     - 1. ``o_axi_bready`` is always 1 outside reset, and ``o_axi_rready``
       falls only while a run waits for room in its FIFO.
   * - ``o_axi_araddr``, ``o_axi_arlen``, ``o_axi_awaddr``,
       ``o_axi_awlen``, ``o_axi_wlast``
     - 0
     - 0 until a sequencer run starts or the diagnosis writer requests its
       first burst
   * - ``o_axi_arid``, ``o_axi_awid``, ``o_axi_arprot``, ``o_axi_awprot``,
       ``o_axi_arsize``, ``o_axi_awsize``, ``o_axi_arburst``,
       ``o_axi_awburst``, ``o_axi_arcache``, ``o_axi_awcache``,
       ``o_axi_wstrb``
     - Constant: ID 0, ``prot`` 0, ``size`` 2, ``burst`` 1 (INCR),
       ``cache`` ``4'b0010``, ``o_axi_wstrb`` ``4'b1111``
     - Constant, as in reset
   * - ``o_axi_wdata``
     - 0
     - 0 in every cycle in which ``o_axi_wvalid`` is 0
   * - ``o_apb_pready``
     - 0, any cycle
     - 1, in every cycle outside reset
   * - ``o_apb_pslverr``
     - 0, any cycle
     - 1 exactly in an access phase (``i_apb_psel`` and ``i_apb_penable``
       high) to an unmapped or unaligned address
   * - ``o_apb_prdata``
     - The register at ``i_apb_paddr`` as it reads after reset, whatever
       ``i_apb_psel`` and ``i_apb_penable`` are, and 0 at an unmapped or
       unaligned address. ``BUILD.latency`` and ``BUILD.latency1`` take
       their values at the second edge that samples ``i_rst_n`` low. After a
       reset of one cycle they read the latencies from before the reset in
       cycle 0 and take their values at the edge that ends it.
     - The current value of the register at ``i_apb_paddr``, by the same
       rule
   * - ``o_irq``
     - 0
     - 0 until software sets a bit of ``IRQ_ENABLE``

``o_tdo`` and ``o_tdo_en`` pass through the TDO latches (see Timing under
TAP). The latches are transparent while the TCK pin is low and also while
``i_rst_n`` is low, so both outputs are 0 in reset whatever TCK does. From
cycle 0 they take the values in the table while TCK is low and keep their last
value while it is high, so with TCK held high through the release they stay 0
until TCK next falls. The synchronized TAP reset is also low
while ``i_rst_n`` is low, and with ``i_trst_n`` high it rises at the end of
cycle 1. The TAP therefore
stays in Test-Logic-Reset through cycle 1 at least. A rising edge of the TCK
pin before the end of cycle 0 is lost, and the first edge that the TAP can
take is one at which the pin rises in cycle 1 or later.

Other builds change only the following rows. With ``IST_EN`` = 0 every AXI
output is 0 at all times, the constants and both ready outputs included. With
``AUTH_EN`` = 0 ``o_auth_nonce_req`` is always 0. With ``BUS_SEGMENTS`` = 1
``o_tbus1_valid`` and ``o_tbus1_data`` are always 0.

Transfers in reset
~~~~~~~~~~~~~~~~~~

No port takes a transfer while the logic behind it is in reset:

- **APB.** ``o_apb_pready`` is 0 in every cycle in which ``i_rst_n`` is 0, so
  no access completes and a write has no effect. An access phase that is
  still held when ``i_rst_n`` rises completes in cycle 0.
- **AXI.** No valid output is high and neither ready output is high, so no
  handshake completes on any channel. Both ready outputs are 1 from cycle 0,
  so the subordinate must be reset with the block and must not return a read
  beat or a write response of a burst issued before the reset.
- **Test-bus pins.** The pin-bus enable is 0 in reset and stays 0 after it
  until the TAP sets it, so words on ``i_tbus_data``, ``i_tbus_valid`` and on
  pin pair 1 are ignored. The input registers take the sequencer's lanes,
  which carry no valid word until a PLAY.
- **Cores.** Every core output is 0, so no core shifts or captures, and
  ``i_core_capture_ack`` and ``i_core_scan_out`` are ignored.
- **Memories.** ``o_mem_ready`` and ``o_mem_ce`` are 0, so no access reaches
  a macro and ``i_sys_ce``, ``i_sys_we``, ``i_sys_addr``, ``i_sys_wdata`` and
  ``i_mem_rdata`` are ignored.
- **OTP.** ``o_otp_req`` is 0, so no request is made. Read data of a request
  taken before the reset may still arrive on ``i_otp_rvalid`` in reset or in
  the load's first cycles, and it is ignored.
- **Nonce.** ``o_auth_nonce_req`` is 0, so ``i_auth_nonce_valid`` is ignored
  and no nonce is taken.

TAP reset
~~~~~~~~~

``i_trst_n`` alone resets the TAP controller to Test-Logic-Reset, its
instruction register to IDCODE and the pin-bus enable to 0. Because the TAP
then owns nothing, the setup network changes master and every SIB closes. It
touches neither the configuration, nor the nodes, the BIST, the logic BIST,
the lock state nor a running fuse load. If the repair-chain SIB was open,
its closing restarts the fuse load (see Locks). This is a change from release
1.0, where the shadow registers were left as the interrupted scan had shifted
them. ``i_trst_n`` is synchronized in ``clk`` by two flops, so the
synchronized TAP reset falls two to three cycles after ``i_trst_n`` falls,
and the TAP leaves reset two to three cycles after ``i_trst_n`` rises. TCK
edges are ignored while the synchronized TAP reset is low.

Entering Test-Logic-Reset by TMS has the same effect as ``i_trst_n``.

The outputs that the TAP drives, directly or through the pin-bus enable,
behave as follows. Every output not named here is unaffected by ``i_trst_n``.

.. list-table::
   :header-rows: 1

   * - Output
     - While the synchronized ``i_trst_n`` is low
     - After it rises
   * - ``o_tdo_en``
     - 0 from the cycle after it falls
     - 0 until the TAP next enters Shift-IR or Shift-DR
   * - ``o_tdo``
     - 0, since ``o_tdo_en`` is 0
     - 0 in every cycle in which ``o_tdo_en`` is 0
   * - ``o_tbus_valid``, ``o_tbus_data``, ``o_tbus1_valid``,
       ``o_tbus1_data``
     - The pin-bus enable clears at the end of the first cycle in which the
       synchronized ``i_trst_n`` is low. Pin words sampled up to that edge
       are taken and return as usual, each after the bus latency. From the
       next edge the input registers take the sequencer's lanes, so the
       return pins carry only the sequencer's words and fail-bitmap words,
       or valid 0.
     - As while it is low, until the TAP sets the pin-bus enable again
   * - ``o_mem_ready``, ``o_mem_row_en``, ``o_mem_row``, ``o_mem_io_en``,
       ``o_mem_io``, ``o_otp_req``, ``o_otp_addr``
     - Unaffected, unless the repair-chain SIB was open. Its closing then
       restarts the fuse load in the next cycle. ``o_mem_ready``,
       ``o_otp_req`` and ``o_otp_addr`` then behave as from cycle 0 of the
       power-on load. The repair outputs keep the values that the
       interrupted scan left until the restarted load shifts the chain, and
       when ``o_mem_ready`` rises they hold the memory's newest good record,
       or 0 without one.
     - As while it is low

``o_tdo_en`` and ``o_tdo`` take these values while the TCK pin is low, by
the latch rule above. ``i_trst_n`` does not open the latches as ``i_rst_n``
does.

TAP
---

The TAP follows IEEE 1149.1. TCK, TMS and TDI are synchronized into ``clk``
with two flops each, and the controller acts on the rising edges of the
synchronized TCK.

Timing
~~~~~~

- The ``clk`` to TCK ratio must be at least 4, and each TCK phase must last at
  least two ``clk`` periods. TCK up to 16 MHz is therefore allowed.
- TMS and TDI must be stable from one ``clk`` period before to one ``clk``
  period after each rising TCK edge. Changing them on the falling edge meets
  this at every allowed rate.
- The register that shifts on a rising TCK edge takes its new value two to
  three ``clk`` cycles (31 to 47 ns) after that edge. TDO and its enable pass
  through latches that are transparent while the TCK pin is low, so outside
  reset ``o_tdo`` and ``o_tdo_en`` change only while TCK is low. The latches
  are also transparent while ``i_rst_n`` is low (see Resets). The next bit is on ``o_tdo``
  at the later of the falling TCK edge and three ``clk`` cycles after the
  rising edge, plus the latch delay. At the fastest TCK this leaves about one
  ``clk`` period before the next rising edge.
- The host samples TDO on the rising edge of TCK.

Instructions
~~~~~~~~~~~~

The instruction register has 4 bits and captures ``0101``.

.. list-table::
   :header-rows: 1

   * - Code
     - Instruction
     - Data register
   * - ``0001``
     - IDCODE (after reset)
     - 32-bit ``IDCODE``, shifted LSB first
   * - ``1000``
     - SETUP
     - the setup network
   * - ``1001``
     - PINBUS
     - 1 bit, the pin-bus enable. Capture-DR loads its value, and Update-DR
       writes it.
   * - ``1010``
     - AUTH
     - 72 bits, the test-access lock (see Test-access lock)
   * - ``1111``
     - BYPASS
     - 1 bit, captures 0
   * - any other
     - BYPASS
     - 1 bit, captures 0

Ownership
~~~~~~~~~

The TAP owns the setup network while it is open and its instruction is SETUP
or PINBUS, or while it is open and the pin-bus enable is 1. Words on the
test-bus pins are taken only while the TAP is open and the pin-bus enable is
1. The pin-bus enable is cleared by ``i_rst_n``, ``i_trst_n``,
Test-Logic-Reset and every entry into the locked state. While the TAP is
locked, SETUP and PINBUS act as BYPASS (1 bit, captures 0), so the pin-bus
enable cannot be set.

Setup network
-------------

The setup network is a chain of segment-insertion bits (SIBs) and register
segments between TDI and TDO. It has two masters. The TAP drives it with its
SETUP instruction, and the sequencer drives it with its SCAN command. The TAP
takes priority: while the TAP owns the network, the sequencer cannot use it,
and a running sequence is aborted at once.

Every SIB closes after ``i_rst_n`` and in the cycle after the owner of the
network changes (TAP, sequencer or none). Each master therefore starts from the
closed network.

Operations
~~~~~~~~~~

The network acts on three operations of its current master:

- **Capture-DR.** Each SIB in the active path loads its state (1 = open).
  Each status segment in the path loads its status fields and 0 into its
  command bits. Configuration segments keep their contents, except read-only
  fields, which load their current value.
- **Shift-DR.** The active path shifts by one position toward TDO. The TDI
  bit enters at the far end, and the bit at position 0 leaves on TDO.
- **Update-DR.** Each SIB in the path takes the bit it holds as its new state,
  unless it is locked. Command bits of status segments in the path act. Each
  configuration segment in the path counts as written.

The active path changes only at Update-DR. Configuration segments are
shifted in place: their bits are the live configuration, and shifting them
changes the configuration bit by bit. A unit's configuration must therefore be
written only while that unit is idle. A configuration write while the unit is
busy has unspecified effects on that unit only. Reading a configuration
segment returns its current value, and the bits shifted in at the same time
become the new value, so a read must shift the same value back.

Status segments have their own shift bits. Capturing them never disturbs
the unit, and a counter that changes in the Capture-DR cycle is captured with
its value from the start of that cycle.

Path and positions
~~~~~~~~~~~~~~~~~~

The network is a list of slots. Each slot is one SIB, followed, toward TDI,
by its segment while the SIB is open. Positions count from TDO. After Capture-DR,
the first bit out of TDO is position 0, and after ``L`` shifts the first bit
shifted in sits at position 0. A field of a segment has its LSB nearest TDO.

With every SIB closed the path is 88 bits, one per slot, in the order below.
Release 1.0 had 80 slots. Slots 80 to 82 were appended for the logic BIST in
release 1.1, and slots 83 to 87 for the fail-bitmap upload, the scheduler and
the bus segments in release 1.2, in every build. This is an interface change:
a program written for release 1.1 must add five bits for the new SIBs at the
TDI end of every scan, and one written for release 1.0 eight bits.

.. list-table:: Slots, from TDO
   :header-rows: 1

   * - Slot
     - Segment
     - Bits
   * - 0
     - global
     - 35
   * - 1 + 2n
     - node ``n`` configuration (n = 0 to 7)
     - 46
   * - 2 + 2n
     - node ``n`` status
     - 37
   * - 17 + 20c
     - controller ``c`` configuration (c = 0 to 2)
     - 277
   * - 18 + 20c
     - controller ``c`` status
     - 16
   * - 19 + 20c
     - fault FIFO ``c`` configuration
     - 4
   * - 20 + 20c
     - fault FIFO ``c`` status
     - 96
   * - 21 + 20c + 2j
     - collar ``8c + j`` configuration (j = 0 to 7)
     - 5
   * - 22 + 20c + 2j
     - collar ``8c + j`` status
     - 2
   * - 77
     - loader configuration
     - 1
   * - 78
     - loader status
     - 46
   * - 79
     - repair chain
     - 832 (default table)
   * - 80
     - logic BIST configuration
     - 80
   * - 81
     - logic BIST status
     - 29
   * - 82
     - logic BIST signatures
     - 256
   * - 83
     - fail-bitmap configuration
     - 20
   * - 84
     - fail-bitmap status
     - 33
   * - 85
     - scheduler configuration
     - 138
   * - 86
     - scheduler status
     - 22
   * - 87
     - bus segment configuration
     - 33

For example, with only slot 1 open the path is 134 bits: position 0 is the
global SIB, position 1 is slot 1's SIB, positions 2 to 47 are node 0's
configuration (bit 0 at position 2), and positions 48 to 133 are the SIBs of
slots 2 to 87.

Locks
~~~~~

The repair-chain SIB (slot 79) is locked closed while the loader owns the
chain (fuse load, Apply, Program), while any March controller is busy, or
while any controller's ``analysis_busy`` is 1. The analysis engines read the
collars' shadow registers until their results are final, and the lock keeps
the chain from shifting under them. While locked it captures 0 and ignores a 1 at Update-DR. While it is open, a
March start is refused, Apply and Program are refused, and every memory is
blocked from the system (``o_mem_ready`` low).

When the repair-chain SIB closes other than at Update-DR, because the network
changes master (``i_trst_n``, Test-Logic-Reset, a relock of the TAP, the end
or abort of a sequence), the scan may have stopped part-way and left every
shadow register shifted. The fuse load then restarts in the next cycle, as
after ``i_rst_n``, and every memory stays held until it ends. The restarted
load clears the ``unfused`` bits like the power-on load, because the shadow
registers then hold the fuse content.

The logic BIST signature SIB (slot 82) is locked while a logic BIST run is
busy and in the Update-DR cycle of a logic BIST start command. With
``LBIST_EN`` = 0 the SIBs of slots 80 to 82 are always locked, with
``FBM_EN`` = 0 those of slots 83 and 84, with ``SCHED_EN`` = 0 those of
slots 85 and 86, and with ``BUS_SEGMENTS`` = 1 that of slot 87.

Global segment
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Description
   * - 3:0
     - ``words``
     - 0
     - ``W - 1``, data slice length in words (W = 1 to 16)
   * - 7:4
     - ``mask_words``
     - 0
     - ``Wm - 1``, mask slice length in words
   * - 23:8
     - ``slices``
     - 0
     - ``P - 1``, data slices per pattern (P = 1 to 65,536)
   * - 31:24
     - ``latency``
     - read-only
     - Latency of pin pair 0 in cycles (see Bus path and Bus segments)
   * - 32
     - ``ist_en``
     - read-only
     - ``IST_EN``
   * - 33
     - ``bira_en``
     - read-only
     - ``BIRA_EN``
   * - 34
     - ``compare_en``
     - read-only
     - ``COMPARE_EN``

The geometry must be written only while every node is idle.

Node configuration segment
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Description
   * - 0
     - ``enable``
     - 0
     - The node is selected.
   * - 1
     - ``compare``
     - 0
     - Compare on. Reads 0 when ``COMPARE_EN`` is 0.
   * - 5:2
     - ``channels``
     - 0
     - ``C - 1``, active channels (C = 1 to 16)
   * - 13:6
     - ``offset``
     - 0
     - ``O``, bit offset of the field in a data slice
   * - 21:14
     - ``mask_offset``
     - 0
     - ``M``, bit offset of the mask bits in a mask slice
   * - 37:22
     - ``shift_length``
     - 0
     - ``S - 1``, shifts per pattern (S = 1 to 65,536)
   * - 45:38
     - ``window``
     - 0
     - Capture window in cycles

A write of this segment (Update-DR with it in the path) returns the node to
idle, clears its status and mask, and ends any handshake (``o_core_capture_req``
low). While the segment is shifted, its ``enable`` bit, and with it the node's
latency, changes with each shift, so words passing the node while it shifts
are unspecified, even when the scan writes back the same value.

Node status segment
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``fail``
     - Sticky compare fail
   * - 1
     - ``overrun``
     - Sticky capture overrun
   * - 2
     - ``framing``
     - Sticky framing error
   * - 3
     - ``busy``
     - Between ``START`` and ``END``
   * - 19:4
     - ``fail_count``
     - Shifts with at least one mismatch, saturating at 65,535
   * - 35:20
     - ``pattern_count``
     - Control words ``CAPTURE`` and ``END`` taken, modulo 65,536
   * - 36
     - ``split``
     - Sticky. A compare-off shift had its expected positions split by a gap,
       and its responses were not returned (see Compare).

All status fields clear on a write of the node's configuration and on
``i_rst_n``.

Controller configuration segment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Description
   * - 16e+15:16e
     - ``element[e]``
     - March C-
     - Element ``e`` (e = 0 to 15), format below
   * - 259:256
     - ``last``
     - 5
     - Index of the last element
   * - 261:260
     - ``background``
     - 0
     - 0 solid, 1 checkerboard, 2 row stripe, 3 column stripe
   * - 262
     - ``fast_row``
     - 0
     - 1 fast-row counting, 0 fast-column counting
   * - 276:263
     - ``xor_mask``
     - 0
     - XOR mask on the address

.. list-table:: Element format
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``down``
     - Address order, 0 up, 1 down
   * - 3:1
     - ``count``
     - Operations, 1 to 6. 0 makes the element a pause. 7 is reserved.
   * - 2k+5:2k+4
     - ``op[k]``
     - Operation ``k`` (k = 0 to 5): bit 0 write, bit 1 inverted background

An element with ``count`` 1 to 6 is an access element. An element with
``count`` 0 is a pause of ``D`` cycles, in which the controller issues no
operation (see Pauses). Its other bits are read as follows, and ``down`` is
ignored:

.. list-table:: Pause element
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``down``
     - Ignored
   * - 3:1
     - ``count``
     - 0
   * - 7:4
     - ``mantissa``
     - ``m``, 0 to 15
   * - 12:8
     - ``exponent``
     - ``x``, 0 to 31. Values above 18 act as 18.
   * - 15:13
     -
     - Ignored. Write 0.

The duration of a pause is ``D = (16 + m) * 2^(min(x, 18) + 2)`` cycles. The
shortest pause (``16'h0000``) is 64 cycles, and the longest (``m`` = 15,
``x`` 18 or more, for example ``16'h12F0``) is ``31 * 2^20`` = 32,505,856
cycles, 508 ms at 64 MHz. Between two neighbouring codes ``D`` grows by
``2^(min(x, 18) + 2)``, which is at most a sixteenth of ``D``. For example
``16'h0A50`` (``m`` = 5, ``x`` = 10) is ``21 * 2^12`` = 86,016 cycles.

An operation is ``r0`` (read, expect background), ``r1`` (read, expect
inverted background), ``w0`` or ``w1``. The reset microcode is March C-,
⇕(w0) ⇑(r0,w1) ⇑(r1,w0) ⇓(r0,w1) ⇓(r1,w0) ⇕(r0), with ⇕ coded as up:

.. list-table::
   :header-rows: 1

   * - Element
     - Value
   * - 0
     - ``16'h0012``
   * - 1
     - ``16'h00C4``
   * - 2
     - ``16'h0064``
   * - 3
     - ``16'h00C5``
   * - 4
     - ``16'h0065``
   * - 5
     - ``16'h0002``
   * - 6 to 15
     - ``16'h0000``

Controller status segment
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``start``
     - Command. A 1 at Update-DR starts a run.
   * - 1
     - ``busy``
     - A run is in progress.
   * - 2
     - ``done``
     - The last run finished. Cleared when a run starts.
   * - 10:3
     - ``fail``
     - Per collar, a read of this run failed (sticky until the next start).
   * - 13:11
     - ``group``
     - Group being tested, or the last one tested.
   * - 14
     - ``refused``
     - The last start was refused. Cleared by an accepted start.
   * - 15
     - ``pausing``
     - The controller is in a pause (see Pauses).

A start while busy is ignored. A start is refused while the repair-chain SIB
is open, while the loader owns the chain, while the controller's
``analysis_busy`` is 1, or when no element from 0 to ``last`` is an access
element (a microcode of pauses only, or one whose access elements all lie
past ``last``). Such a microcode would issue no access in any group, so no
group would ever release its granted weight. A refused start sets
``refused`` and changes nothing else. With the scheduler on, an accepted start
is first checked against the budget (see Power-budgeted scheduler).

Release 1.4 added ``pausing``, so the controller status segment grew from 15
to 16 bits. This is an interface change: a scan that passes through an open
controller status segment is one bit longer for each.

Fault FIFO configuration segment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Description
   * - 0
     - ``log_only``
     - 0
     - 1 keeps records in the FIFO as a fail log, 0 feeds them to
       redundancy analysis. Reads 1 and ignores writes when ``BIRA_EN`` is 0.
   * - 3:1
     - ``select``
     - 0
     - Memory slot whose analysis solution the status segment shows. Reads 0
       and ignores writes when ``BIRA_EN`` is 0.

Fault FIFO status segment
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``pop``
     - Command. A 1 at Update-DR removes the head record, if the FIFO held a
       record at the preceding Capture-DR.
   * - 1
     - ``head_valid``
     - The FIFO holds a record.
   * - 5:2
     - ``count``
     - Records in the FIFO.
   * - 32:6
     - ``head``
     - The head record (fault record format, below).
   * - 56:33
     - ``result``
     - Per slot ``s``, bits ``35+3s:33+3s``: ``{changed, status[1:0]}`` of
       redundancy analysis.
   * - 57
     - ``analysis_busy``
     - Analysis of the controller's run is still going on (below).
   * - 95:58
     - ``solution``
     - The analysis solution of slot ``select``, in repair value format.
       Valid while ``analysis_busy`` is 0.

With ``BIRA_EN`` = 0 every slot's result reads ``3'b011`` (not tested),
``analysis_busy`` reads 0 and ``solution`` reads 0.

Collar configuration segment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Description
   * - 0
     - ``enable``
     - 0
     - The memory takes part in its controller's runs.
   * - 3:1
     - ``group``
     - 0
     - Group number, 0 to 7.
   * - 4
     - ``latency2``
     - 0
     - Read latency 2 (1 when 0). Reads 0 and ignores writes in collars built
       for a largest read latency of 1.

Collar status segment
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``fail``
     - A read of the current or last run failed.
   * - 1
     - ``ready``
     - The value of ``o_mem_ready``.

Loader segments
~~~~~~~~~~~~~~~

.. list-table:: Loader configuration
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Description
   * - 0
     - ``program_enable``
     - 0
     - Program is accepted only while this is 1.

.. list-table:: Loader status
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``apply``
     - Command. A 1 at Update-DR requests Apply.
   * - 1
     - ``program``
     - Command. A 1 at Update-DR requests Program.
   * - 2
     - ``load_busy``
     - The power-on load is running.
   * - 3
     - ``load_done``
     - The load has ended.
   * - 4
     - ``load_error``
     - The load stopped at a bad CRC, an invalid index or a record past the end.
   * - 5
     - ``apply_busy``
     - Apply is running.
   * - 6
     - ``program_busy``
     - Program is running.
   * - 7
     - ``program_done``
     - The last Program ended (with or without error).
   * - 10:8
     - ``program_error``
     - Program error code (below).
   * - 21:11
     - ``fuse_used``
     - Fuse bits in use, the position of the end of the list.
   * - 45:22
     - ``unfused``
     - Per memory, Apply changed the repair and no Program has fused it.

Repair chain
~~~~~~~~~~~~

The repair chain slot is the 24 shadow registers in series, shifted in place.
Position 0 is bit 0 of memory 0's shadow register, followed by the rest of
memory 0, then memory 1, and so on to memory 23. The shadow register of a
memory with ``R`` row bits and ``I`` I/O bits is:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - spare row 0 enable
   * - 1
     - spare row 1 enable
   * - 2
     - spare I/O 0 enable
   * - 3
     - spare I/O 1 enable
   * - 4+R-1:4
     - row replaced by spare row 0
   * - 4+2R-1:4+R
     - row replaced by spare row 1
   * - 4+2R+I-1:4+2R
     - I/O replaced by spare I/O 0
   * - 4+2R+2I-1:4+2R+I
     - I/O replaced by spare I/O 1

The analysis results and the engine's testbench use the same fields at fixed
widths, which we call the repair value format (38 bits). Fields above a
memory's own row and I/O widths are 0.

.. list-table:: Repair value format
   :header-rows: 1

   * - Bits
     - Field
   * - 0, 1
     - spare row 0 and 1 enables
   * - 2, 3
     - spare I/O 0 and 1 enables
   * - 14:4
     - row replaced by spare row 0
   * - 25:15
     - row replaced by spare row 1
   * - 31:26
     - I/O replaced by spare I/O 0
   * - 37:32
     - I/O replaced by spare I/O 1

The shadow register drives the memory's repair ports directly. Shifting the
chain changes the live repairs, so every memory is blocked from the system
(``o_mem_ready`` low, system requests dropped) while the chain SIB is open or
the loader owns the chain.

Test bus and stream format
--------------------------

Bus path
~~~~~~~~

This section describes serial mode, the only mode of a build with
``BUS_SEGMENTS`` = 1 and the mode after ``i_rst_n`` in every build. Parallel
mode is described under Bus segments.

The input register takes the word on pin pair 0 at the end of each cycle
while the pin-bus enable is 1, and the sequencer's lane 0 word otherwise (a
gap when the sequencer is not playing). The word then passes node 0 to node 7, with
``PIPE_STAGES`` registers between consecutive nodes, and the return register
drives ``o_tbus_data`` and ``o_tbus_valid``. While fail entries go to the
pins, the return register carries them instead (see Fail-bitmap upload). A
selected node delays the bus by ``NODE_LATENCY`` = 5 cycles, and a deselected node by 1. The pin-to-pin
latency is

``latency = 2 + 5 * (selected nodes) + (8 - selected nodes) + 7 * PIPE_STAGES``

and a word on the pins in cycle ``t`` appears on the outputs in cycle
``t + latency``, whether valid or not. The global segment reports the latency
for the current configuration. Node ``n`` sees the word in cycle
``t + 1 + n * PIPE_STAGES`` plus the latencies of nodes 0 to ``n - 1``, which
we call the word's arrival at node ``n``.

Words pass through a node unchanged except where a compare-off node writes
responses into its own field. The tester must place the fields of different
nodes so that they do not overlap.

Pattern set
~~~~~~~~~~~

A pattern set is a sequence of valid words. Gaps (valid low) carry nothing and
do not count. The set is:

- a ``START`` control word;
- each pattern: a mask slice of ``Wm`` words if the preceding control word
  had its mask-follows flag set, then ``P`` data slices of ``W`` words, then
  one control word, ``CAPTURE`` or, after the last pattern, ``END``.

An idle node waits for ``START`` and ignores every other word. A selected node
then counts words, slices and patterns itself and recognizes control words by
position only.

Control words
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 15:4
     - sync
     - ``12'hA5C``
   * - 3
     - reserved
     - 0
   * - 2
     - mask-follows
     - 1 if the next pattern begins with a mask slice
   * - 1:0
     - opcode
     - ``01`` START, ``10`` CAPTURE, ``11`` END

For example, ``16'hA5C6`` is CAPTURE with a mask slice next, and ``16'hA5C3``
is END. At a control position, a word that is not CAPTURE or END with the
sync field and the reserved bit 0 is a framing error. The mask-follows flag of
END is ignored.

Slices and fields
~~~~~~~~~~~~~~~~~

Bit ``b`` of a slice is bit ``b % 16`` of its word ``b / 16``. A node with
``C`` channels owns bits ``O`` to ``O + 2C - 1`` of every data slice:
stimulus for channel ``i`` at bit ``O + i`` and the expected bit for channel
``i`` at bit ``O + C + i``. Its mask bit for channel ``i`` is bit ``M + i`` of
the mask slice. Fields may cross word boundaries and end in the last word of a
slice. A field must lie inside the slice (``O + 2C <= 16 W`` and
``M + C <= 16 Wm``). Bits outside every node's field are padding.

A set mask bit excludes its channel from compare until the first shift of
the pattern that the next mask slice begins. The mask is cleared by a
configuration write, and otherwise holds across patterns and pattern sets.

Shifting
~~~~~~~~

A node shifts once for each data slice in its shift range, the last ``S`` of
the ``P`` slices of each pattern (all ``P`` if ``S > P``), so that scan-in ends
at capture. Let ``a`` be the arrival at the node of the word holding the last
bit of its field (bit ``O + 2C - 1``). The shift for that slice is cycle
``a + 2``: ``o_core_shift_en`` is high in that cycle, ``o_core_scan_in``
carries the slice's stimulus bits, and the core's chains shift at the end of
it. The response of the shift is ``i_core_scan_out`` in the same cycle, the
chain output before the shift. For shift ``j`` of a pattern it is therefore bit
``j`` of the previous pattern's captured response.

Slices outside the shift range cause no shift and no compare.

Compare
~~~~~~~

With compare on, each expected bit of a shift whose channel is not masked is
compared with the response bit of its channel. A shift with at least one
mismatch sets ``fail`` and increments ``fail_count``, which saturates at
65,535. The bus passes the node unchanged.

With compare off, the node writes the response bits of a shift into the
expected positions of the same slice, channel ``i`` at bit ``O + C + i``, and
the returned stream carries them. Masks are ignored. Expected positions of
slices outside the shift range, and of slices not applied, pass unchanged.

The expected positions of a slice lie in one word or span two. When they span
two and the later word arrives at the node more than one cycle after the
earlier one (a gap on the bus between them), the node cannot return that
shift's responses. It then writes none of them, so every expected position of
that slice passes unchanged, and it sets the sticky ``split`` status bit. The
shift itself takes place as usual. Gaps anywhere else in the stream, inside
the field or not, do not affect the returned data, and ``split`` is never set
with compare on or for a slice that is not applied. A tester or sequencer
that reads ``split`` as 1 must treat the returned responses of the node's
patterns since the last configuration write as incomplete.

A gap does move the shifts after it relative to the capture handshake. In a
stream that meets the response limit only without gaps, a gap can therefore
decide whether a slice is dropped for overrun, and with it the returned data.

The expected bits of the first pattern after ``START`` are compared with the
chains' contents before any capture, so the tester normally masks them.

Scan enable
~~~~~~~~~~~

``o_core_scan_en`` rises in cycle ``s + 2`` after the arrival ``s`` of
``START``, and falls in cycle ``e + 2`` after the arrival ``e`` of ``END``.
It is also low during each capture, as below.

Capture handshake
~~~~~~~~~~~~~~~~~

For a ``CAPTURE`` word arriving at the node in cycle ``c``, ``o_core_scan_en``
falls and ``o_core_capture_req`` rises in cycle ``R = c + 2``. The clock
controller captures once, with the captured response on ``i_core_scan_out``,
and raises ``i_core_capture_ack``. Let ``A`` be the first cycle in which the
node sees ``i_core_capture_ack`` high. Then ``o_core_capture_req`` falls and
``o_core_scan_en`` rises in cycle ``A + 1``, and the next shift can come in
cycle ``A + 1`` at the earliest. The clock controller then lowers the
acknowledge. It must be low again before the next ``CAPTURE``, which lets the
return to zero overlap the next pattern's shifts.

The node sets the sticky ``overrun`` in these cases, and the stream never
waits:

- The acknowledge is late: ``A - R > window``, or no acknowledge has come by
  cycle ``R + window + 1``.
- A slice of the shift range whose shift cycle would be ``A`` or earlier is
  counted but not applied: no shift and no compare.
- The acknowledge is still high in cycle ``c`` of the next ``CAPTURE``.
  ``o_core_scan_en`` still falls in cycle ``c + 2``, and the request rises one
  cycle after the acknowledge is first seen low from cycle ``c + 1`` on, but
  not before ``c + 2``. The cycle it rises is ``R`` for the rules above.

``END`` causes no capture. The first pattern after ``START`` shifts without a
handshake.

A handshake that is still open (request high, no acknowledge yet) when the
next ``CAPTURE`` arrives absorbs that capture: the request stays high and the
window is not restarted. One that is open at ``END`` or ``START`` runs to
completion, and after ``START`` the node shifts only once the acknowledge has
come, so slices before it set overrun. Without an acknowledge the request
stays high until the configuration is written.

**Response limit.** A node meets its stream when its clock controller's
response ``d = A - R`` leaves the first shift of the next pattern at ``A + 1``
or later. For the six-core concurrent stream (W = 12, Wm = 6, a mask slice
every pattern, node ``k`` at ``O = 32k`` with 16 channels, ``S = P``), the
first shift of node ``k`` is cycle ``c + 10 + 2k``, so the limit is
``d <= 7 + 2k``, and ``d <= 7`` for node 0. The window is set to the same
limit.

Framing errors
~~~~~~~~~~~~~~

A framing error sets the sticky ``framing`` bit. The node then ignores the
stream (the bus still passes with the node's latency), and from cycle
``f + 2`` after the arrival ``f`` of the bad word holds ``o_core_scan_en``,
``o_core_shift_en`` and ``o_core_capture_req`` low, as after ``END``. It
stays so until its configuration is written again. A node with a framing error
is not busy, so its configuration may be written. Slices taken before the bad
word are applied as usual.

Draining
~~~~~~~~

A node has applied the last slices of a stream once the ``END`` word has left
the return register, ``latency`` cycles after it entered the input register.
The tester and the sequencer read node status, and write node configuration,
only after that. ``busy`` falls earlier, while the last shift and its
returned responses may still be in the node.

Bus efficiency
~~~~~~~~~~~~~~

For the six-core concurrent test with 16 channels each, ``W = 12`` words carry
no padding, and the overhead per pattern is the 6-word mask slice and one
control word. The efficiency is ``12P / (12P + 7)``, at least 95 % for
``P >= 12``.

The split six-core test runs the same cores in parallel mode, cores 0 to 2 on
segment 0 and cores 4 to 6 on segment 1. Each segment has ``W = 6``,
``Wm = 6`` and a mask slice every pattern, with its three nodes at ``O = 0``,
32 and 64. The efficiency of each segment is ``6P / (6P + 7)``, at least 95 %
for ``P >= 23``, and the test runs ``P = 24``: 144 of 151 words (95.4 %). A
pattern then takes 151 cycles against 295 in serial mode. The targets are at
least 95 % on each segment, at most 8 words of overhead per pattern, and at
most 55 % of the serial mode's cycles for the whole set, from the pins and
from the sequencer.

Bus segments
------------

With ``BUS_SEGMENTS`` = 2 the bus is split into two segments of four nodes.
Segment 0 is nodes 0 to 3 and segment 1 nodes 4 to 7. Each segment has its own
input register and return register. The bus runs in one of two modes, set by
the ``parallel`` bit of slot 87:

- **Serial mode** (``parallel`` 0, after ``i_rst_n``). Node 4 takes the output
  of node 3 through the usual ``PIPE_STAGES`` registers, and pin pair 0
  returns the output of node 7. Every stream, the latency and the timing are
  those of the Bus path section. Pin pair 1's inputs are ignored and its
  outputs are 0.
- **Parallel mode** (``parallel`` 1). Segment ``s`` takes pin pair ``s``
  while the pin-bus enable is 1, or the sequencer's lane ``s`` otherwise (a
  gap when that lane is not playing), and returns on pin pair ``s``. No word
  passes from node 3 to node 4. Nodes 0 to 3 count with the geometry of the
  global segment, and nodes 4 to 7 with segment 1's geometry from slot 87.

Each segment is a bus of its own in parallel mode. Everything in Test bus and
stream format applies to it with its own pins, geometry and latency, and the
two pattern sets may differ in geometry, length and timing.

Configuration segment
~~~~~~~~~~~~~~~~~~~~~

Slot 87 is a configuration segment, shifted in place like the global segment.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Description
   * - 0
     - ``parallel``
     - 0
     - 1 parallel mode, 0 serial mode
   * - 4:1
     - ``words``
     - 0
     - ``W - 1`` of segment 1
   * - 8:5
     - ``mask_words``
     - 0
     - ``Wm - 1`` of segment 1
   * - 24:9
     - ``slices``
     - 0
     - ``P - 1`` of segment 1
   * - 32:25
     - ``latency``
     - read-only
     - Latency of pin pair 1 in cycles, 0 in serial mode

The segment must be written only while every node is idle, no PLAY runs and
no valid word is on its way through the bus. Every scan with slot 87 open
shifts it in place and so counts as a write, even when it shifts the same
value back, because ``parallel`` takes each bit that passes. A tester that
polls status while it streams closes slot 87 first. The new mode and geometry
apply to the words that enter the input registers after the Update-DR of that
write. Segment 1's geometry has no effect in serial mode.

Latency
~~~~~~~

A selected node delays its segment by ``NODE_LATENCY`` = 5 cycles and a
deselected node by 1, as on the single bus. In parallel mode a word on pin
pair ``s`` in cycle ``t`` appears on the outputs of pin pair ``s`` in cycle
``t + latency_s``, whether valid or not, with

``latency_s = 2 + 5 * sel_s + (4 - sel_s) + 3 * PIPE_STAGES``

where ``sel_s`` is the number of selected nodes of segment ``s``. Node
``4s + j`` sees the word in cycle ``t + 1 + j * PIPE_STAGES`` plus the
latencies of the nodes of segment ``s`` before it. The global segment's
``latency`` field gives ``latency_0`` and slot 87's ``latency`` field gives
``latency_1``. In serial mode the global field gives the latency of the whole
bus and slot 87's field reads 0. ``BUILD`` reports the same two values. Both
follow the current node enables and mode.

Draining in parallel mode follows the Draining section for each segment on
its own. A node of segment ``s`` has applied the last slices of its stream
once ``END`` has left the return register of segment ``s``, ``latency_s``
cycles after it entered the segment's input register.

Capture response limit
~~~~~~~~~~~~~~~~~~~~~~

The response limit of the Capture handshake section holds in both modes and
follows from each node's own stream. When every pattern starts with a mask
slice, ``S = P`` and the stream has no gaps, the first shift of the next
pattern comes in cycle ``c + Wm + 3 + q``, with ``q = (O + 2C - 1) / 16`` the
word of the node's last field bit, so the limit is ``d <= Wm + q``. On the
split six-core stream (see Bus efficiency) the three nodes of each segment
get ``d <= 7``, 9 and 11, the limits of nodes 0 to 2 on the released six-core
stream. The split stream pads its mask slices to 6 words for this reason.
With 3-word mask slices the first node's limit would be 4, below the
released clock controllers' response.

Sequencer lanes
~~~~~~~~~~~~~~~

The sequencer drives two lanes of bus words, lane 0 to segment 0's input
register and lane 1 to segment 1's. In serial mode only lane 0 is used, and it
feeds the whole bus. The PLAY command's lane field (see Commands) selects
lane 0, lane 1 or both. A PLAY on both lanes reads one 32-bit payload word a
cycle, which needs the read rate given under Commands.

Build with one segment
~~~~~~~~~~~~~~~~~~~~~~

With ``BUS_SEGMENTS`` = 1 the bus is always in serial mode. The ports of pin
pair 1 exist, its inputs are ignored and its outputs are 0. The SIB of slot 87
captures 0 and never opens, ``BUILD.segments`` and ``BUILD.latency1`` read 0,
and a PLAY with a lane field other than lane 0 is an unknown command.

Resets
~~~~~~

``i_rst_n`` sets serial mode and clears segment 1's geometry and the valid
bits of both input registers and both return registers, so pin pair 1's
outputs are 0 in the first cycle after reset. Each return register drives 0
on its data pins while its valid bit is 0. ``i_trst_n`` and Test-Logic-Reset clear the pin-bus
enable, so both input registers take the sequencer's lanes, and leave the mode
and segment 1's geometry as they are.

Memory test
-----------

Macro contract
~~~~~~~~~~~~~~

A macro access is a cycle with ``o_mem_ce`` high, at the end of which the
macro acts. A write stores ``o_mem_wdata`` at ``o_mem_addr``. A read with read
latency ``L`` shows the word on ``i_mem_rdata`` from cycle ``t + L`` for a
read in cycle ``t``, and the output then holds until the data of the next
read. Writes and idle cycles do not change it. A read followed by a write to
the same address in the next cycle returns the old word.

The address is ``{row, column}``, with the column in the low
``log2(column mux)`` bits. Data bit ``b`` is I/O ``b``. The physical column of
bit ``b`` of a word at column ``k`` is ``b * mux + k``.

Spare rows and spare I/Os replace whole rows and I/Os through the repair
ports. An enabled spare row ``s`` takes every access to row ``o_mem_row[s]``,
and an enabled spare I/O ``s`` takes bit ``o_mem_io[s]`` of every word. Spare
row 0 wins if both name the same row. Spare rows share the bit lines and sense
amplifiers of the main array, so a fault in an I/O's column circuits also
affects spare rows. Likewise spare I/O 0 wins if both spare I/Os name the
same I/O. A spare row has its own cells for the spare I/Os, so the bit of a
replaced I/O in a replaced row comes from the cell where the spare row meets
the spare I/O.

System port and ready
~~~~~~~~~~~~~~~~~~~~~

``o_mem_ready`` is low while the memory is under test (its collar is enabled
and its controller is busy, but not during the scheduler's start check), while the fuse load runs, while the chain SIB is
open, while the loader owns the chain, and during ``i_rst_n``. In a cycle in
which ``o_mem_ready`` is high, the macro inputs follow ``i_sys_ce``,
``i_sys_we``, ``i_sys_addr`` and ``i_sys_wdata`` combinationally. In a cycle in
which it is low, the system inputs are ignored. ``o_mem_ready`` is a register
output, and it falls at least one cycle before the first test access.

March run
~~~~~~~~~

A start runs the algorithm for each group in increasing group number,
skipping groups without an enabled collar. Within a group, every enabled
collar runs in lock step over ``N``, the largest depth in the group. For each
element ``0`` to ``last``, in the element's address order, and for each
address index ``i`` (``0`` to ``N - 1`` up, ``N - 1`` to ``0`` down), the
element's operations are issued in order, one per cycle.

The address index becomes an address as follows, with ``cb`` the controller's
column bits and ``rb`` the largest row-bit count in the group:

- fast-column: ``address = i``;
- fast-row: ``row = i % 2^rb`` and ``column = i / 2^rb``;
- then ``address = address ^ (xor_mask & (N - 1))``.

A collar ignores an operation whose row is beyond its own rows. Every address
of every memory is thus visited exactly once per element.

The expected data of I/O ``b`` at row ``r`` and column ``k``, with physical
column ``p = b * mux + k``, is:

.. list-table::
   :header-rows: 1

   * - Background
     - Bit value
   * - solid
     - 0
   * - checkerboard
     - ``(r + p) % 2``
   * - row stripe
     - ``r % 2``
   * - column stripe
     - ``p % 2``

and it is inverted for ``r1`` and ``w1``. A write writes the expected data.

Between the elements of a group the controller adds no cycle: the first
operation of an access element issues in the cycle after the last operation
of the element before it, unless hold or a pause (below) delays it.

A run without failures takes at most ``10 N + 64`` cycles per group for March
C-, counted from the cycle of the first to the cycle of the last macro access
of the group, both included. ``busy`` falls only after every record of the
run is in the FIFO and, for a diagnosed controller, every entry of the run has
left (see Fail-bitmap upload). Each
operation reaches each memory exactly once and in algorithm order, whatever
pauses the fault FIFO or a diagnosed controller's entry register causes.

Pauses
~~~~~~

A pause element holds every memory of the group without access for ``D``
cycles, so that a cell that loses its value some time after it was written
(a data-retention fault) is read after that time. A pause runs once per
group, like every element, and may stand anywhere in the microcode, first and
last included. An operation issues in a cycle in which it is on the operation
bus and hold is low, and that cycle is its macro access.

- **After an access.** Let the last operation before a pause issue in cycle
  ``x``. The pause counts cycles ``x`` to ``x + D - 1``. If hold is low in
  cycle ``x + D``, the first operation after the pause issues in cycle
  ``x + D + 1``, so the memories see exactly ``D`` cycles without an access.
- **Pauses in a row** add up. With pauses of ``D1`` to ``Dk`` between two
  access elements, the first access after them is in cycle
  ``x + D1 + ... + Dk + 1`` when no hold delays it.
- **Leading pause.** A pause before the group's first access element counts
  from the cycle after the group's grant. With the grant in cycle ``G`` (see
  Requests and grants, and with the scheduler off the cycle in which the
  controller makes its request), the leading pauses count cycles ``G + 1`` to
  ``G + D``, where ``D`` is their sum, and the group's first macro access is
  in cycle ``G + D + 2`` when no hold delays it.
- **Trailing pause.** A pause after the group's last access element, up to
  ``last``, keeps the controller in the group for ``D`` more cycles. With the
  group's last access in cycle ``x``, the controller makes its request for the
  next group in cycle ``x + D + 1``, and a run whose last group it is ends
  ``D`` cycles later than without the pause. The group's weight is still
  released at its last access (see Release), so a trailing pause holds no
  weight.
- **Hold.** Hold never stops a pause, because nothing issues. A pause starts
  only once the operation before it has issued, so hold on that operation
  delays the whole pause. The first operation after a pause waits for hold
  like any operation: it is placed on the bus at the end of the first cycle
  from cycle ``x + D`` on (``G + D + 1`` for a leading pause) in which hold is
  low, and issues in the next cycle in which hold is low.
- **Reads in flight.** The reads issued before a pause complete as usual.
  Their records reach the FIFO, and their fail entries leave, during the
  pause.
- **Status.** ``pausing`` reads 1 in cycles ``x + 1`` to ``x + D`` of a pause
  after an access, in cycles ``G + 2`` to ``G + D + 1`` of a leading pause,
  through pauses in a row without a gap, and 0 at every other time. The
  controller stays busy through every pause, and its memories stay under test
  (``o_mem_ready`` low).
- **Other cycle counts.** Every cycle count of a run that the specification
  states grows by the ``D`` of the pauses that lie between its two ends, and
  by nothing else. The reset microcode has no pause, so the ``10 N + 64``
  bound of March C- is unchanged.
- **Resets and writes.** ``i_rst_n`` ends a pause with the rest of the run.
  ``i_trst_n`` does not affect it. A configuration write while the controller
  is busy has unspecified effects on that controller only, as for every unit,
  but a pause that has started still ends within 32,505,856 cycles, the
  largest ``D``, whatever the written bits become.

In a retention test a cell's gap between its write and its next read is the
pause plus the cycles of the two elements' address orders. The reset
microcode reads each cell at most about ``4 N`` cycles after writing it (the
``w0`` of ``⇑(r1,w0)`` at address 0 and the ``r0`` of ``⇓(r0,w1)`` at the
same address).

Fault records
~~~~~~~~~~~~~

A read whose data differs from the expected data in any bit yields a fault
record (its row is the row of the address, also when a spare row serves it), and sets the collar's ``fail`` and the controller's per-collar
``fail``.

.. list-table:: Fault record (27 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``more``
     - More than two I/Os failed.
   * - 6:1
     - ``last_io``
     - Highest failing I/O.
   * - 12:7
     - ``first_io``
     - Lowest failing I/O.
   * - 23:13
     - ``row``
     - Row of the failing read.
   * - 26:24
     - ``slot``
     - Memory slot within the controller.

Each controller moves at most one record per cycle into its FIFO, taking the
collars in round-robin order. The records of one memory reach the FIFO in the
order of its failing reads, and none is lost or duplicated. The order between
memories is free. A record that cannot move, because the FIFO is full or
another collar's record goes first, pauses the controller as below, and a
pause costs cycles but never changes the sequence of accesses.

Every collar keeps the record of one failing read in a register, from which
the controller takes it. A read in cycle ``t`` is compared in cycle ``t + L``
at read latency ``L``, its record loads at the end of that cycle, and it can
be taken from the next cycle on.

With ``latency2`` clear, the controller pauses (no operation issues) in every
cycle in which a collar's record register is full and not taken while a read
of that collar is at compare. A read is at compare in the cycle after it, and
again in each cycle after one in which its collar paused the controller this
way, because the macro keeps its data meanwhile. The pause follows from the waiting
record alone, so a read that passes pauses behind a waiting record as a
failing one does. A failing read whose record is taken in the cycle after its
compare costs no cycle, and so does one that no read of its collar follows in
the next cycle while its record waits.

A collar with ``latency2`` set also pauses its controller when one of its
reads fails while its next read is already in the macro. With the failing read
in cycle ``t`` and the collar's next read in cycle ``t + 1``, no operation
issues in cycle ``t + 2``, the cycle in which the failing read is compared,
and the operation due then issues in cycle ``t + 3`` at the earliest. A
failing read followed by a write or by a cycle without access costs no cycle.
While a record waits behind a full FIFO or another collar's record, such a
collar pauses the controller as needed.

Fault FIFO and fail log
~~~~~~~~~~~~~~~~~~~~~~~

Each controller has a FIFO of ``FIFO_DEPTH`` records. In log-only operation
the records stay in it until popped through the FIFO status segment or the
fail-log registers. A full FIFO pauses the March until a record is popped.

The FIFO is idle, and its configuration segment may be written, only while
its controller's ``busy``, ``head_valid`` and ``analysis_busy`` are all 0.
Because ``log_only`` changes bit by bit while the segment shifts (Setup
network, Operations), a scan through it at another time can hand records of a
fail log to the engine, and they leave the log unseen. A fail log must
therefore be drained before a scan whose path holds the FIFO's configuration
segment, even one that shifts the same value back.

Redundancy analysis
~~~~~~~~~~~~~~~~~~~

With ``log_only`` 0, each controller's engine removes one record per cycle
from the head of its FIFO, whenever one is there. For each memory slot it keeps
six candidate repairs, one per order in which two spare rows (R) and two spare
I/Os (C) are taken. We number them 0 to 5: RRCC, RCRC, RCCR, CRRC, CRCR, CCRR.

**Start of a test.** When a run starts with ``log_only`` 0, every slot whose
collar is enabled starts a test. Its status becomes 0 (clean) and its changed
flag 0, and every candidate is alive and holds the memory's current shadow
value. The rows and I/Os of that value are the memory's *replaced* lines for
the whole test. Fields of spares that are not enabled are kept as they are.
Slots whose collar is not enabled keep their results, and a record of a slot
whose status is 3 changes nothing. A run in log-only operation starts no test.

**Spares.** A candidate takes a free spare row for a row, or a free spare I/O
for an I/O, always the lower-numbered free one. Lines that a candidate takes
during the test are its *new* lines. The candidate's order is a string of four
letters. Each spare in use, replaced or new, consumes the first unconsumed
letter of its kind, so the unconsumed letters are exactly the free spares. The
candidate's *next spare* is the kind of its first unconsumed letter.

**Records.** A record names row ``r`` and its failing I/Os: ``first_io`` and
``last_io`` (one I/O when they are equal), or more than two I/Os, not named,
when ``more`` is 1. Each alive candidate applies the first rule that matches:

1. ``r`` is a replaced row, so the fault lies in a spare row. If ``more`` is 1
   or a failing I/O is a replaced I/O, the candidate is dropped. Otherwise each
   failing I/O that is not a new I/O of the candidate, ``first_io`` first,
   takes a free spare I/O, and the candidate is dropped if there are not enough.
2. ``r`` is a new row of the candidate. Nothing changes.
3. A failing I/O is a replaced I/O, or ``more`` is 1, or the failing I/Os
   that are not new I/Os of the candidate outnumber its free spare I/Os. The
   row is forced: the candidate takes a free spare row for ``r``, or is dropped
   if none is free.
4. Otherwise each failing I/O that is not a new I/O of the candidate,
   ``first_io`` before ``last_io``, takes the candidate's next spare: a spare
   row for ``r``, after which the rest of the record is covered, or a spare
   I/O for that I/O. The candidate is dropped if no spare is free.

Must-repair follows from these rules in both directions. A record with more
failing I/Os than the free spare I/Os can cover forces its row (rule 3). By
the third distinct failing I/O of one row, the candidate has spent both spare
I/Os on the first two unless it took the row, so the row is forced. By the
third distinct row of one failing I/O, it has spent both spare rows unless it
took the I/O, so the I/O is the only spare left. A stuck I/O seen in a
replaced row thus takes a free spare I/O (rule 1) and is not flagged. Only a
fault in a replaced row and a replaced I/O at once, or a record with ``more``
in a replaced row, makes a candidate unrepairable by itself.

**Results.** Per slot the engine keeps a status (0 clean, 1 repaired, 2
unrepairable, 3 not tested, which is also the value after ``i_rst_n``), a
changed flag and a solution. After each record of a test the status is 1 and
the changed flag 1 if a candidate is alive, and the status is 2 and the changed
flag 0 otherwise. The solution is the alive candidate with the fewest spares in
use, the lower number winning a tie, as its repair value (replaced and new
lines). It is the memory's current shadow value with status 0, and 0 with
status 2 or 3. The chain SIB is locked while ``analysis_busy`` is 1, so the
current value is the starting value until the results are final. A spare is never assigned twice, and no reported repair leaves a seen fault
uncovered. Apply clears the changed flag of each slot whose solution it puts
into the shadow register, so a second Apply never marks the repair again.

With ``log_only`` 0 only the engine removes records from the FIFO, and pops
from the status segment or APB are ignored. ``analysis_busy`` is 1 while the
controller is busy, a record is on its way to the FIFO or in it, or a record
is in the engine, in a run with ``log_only`` 0. The results of the
run are final in the first cycle in which it is 0. In log-only operation it is
0.

The engine must repair at least 98 % of the fault maps that an exhaustive
allocator finds repairable.

Fuse
----

Record format
~~~~~~~~~~~~~

Fuse bit ``k`` is bit ``k % 32`` of OTP word ``k / 32``. Records are packed
from bit 0, back to back, with these fields in bit order:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - start
     - 1
     - 1. A blank OTP reads 0.
   * - index
     - 5
     - Memory 0 to 23, LSB first.
   * - enables
     - 4
     - spare row 0, spare row 1, spare I/O 0, spare I/O 1
   * - fields
     - per enable
     - For each enabled spare in the order above, its row (R bits) or I/O
       (I bits), LSB first.
   * - CRC
     - 8
     - CRC-8, MSB first.

The CRC uses the polynomial ``x^8 + x^2 + x + 1`` (``0x07``) with initial value
``0xFF`` and no final XOR, over every record bit from the start bit to the
last field bit, in fuse order. Bit-serially, for each bit ``d``:
``f = crc[7] ^ d``, ``crc = (crc << 1) & 0xFF``, and ``crc ^= 0x07`` when
``f`` is 1. A record is 18 to 52 bits long with the default table.

A **skip record** is six ones (start bit and index 31). The loader passes over
it. An index from 24 to 30 is invalid.

Power-on load
~~~~~~~~~~~~~

The load starts when ``i_rst_n`` rises and ends within 2,000 cycles for a full
fuse. It reads every OTP word at least once, and may read a word again. It
parses the records from bit 0:

- A zero start bit ends the list.
- A skip record is passed over.
- An invalid index, a CRC mismatch or a record running past bit 1,023 stops
  parsing and sets ``load_error``.
- Otherwise the record becomes the newest one of its memory.

The shadow register of each memory then receives the fields of its newest
good record, or 0 if it has none. Records found before an error are still
loaded, and the hold on the memories is released in every case. ``fuse_used``
is the position where parsing ended, which after an error is the first bit of
the bad record. ``i_rst_n`` during the load restarts it,
and ``i_trst_n`` has no effect on it.

A load also runs again when the repair-chain SIB is closed by a change of
master (see Locks). It then starts in the cycle after the SIB closes, which
counts as its cycle 0, and behaves as the power-on load: ``load_busy`` is 1
and ``load_done`` 0 until it ends, ``load_error`` and ``fuse_used`` take its
outcome, the ``unfused`` bits clear, every memory is held until it ends and
``fuse_done`` is set when it ends.

We count the load from the first cycle in which ``i_rst_n`` is high (cycle 0).
``load_busy`` is 1 from cycle 0 until the load ends, when ``load_done`` rises
and stays 1 until the next reset or restarted load. ``o_mem_ready`` of an idle memory rises by
cycle 2,000 at the latest, whatever the fuse holds and with OTP read latencies
up to 8 cycles. A system request in the first cycle with ``o_mem_ready`` high
is taken.

Apply
~~~~~

Apply rotates the chain once and replaces each memory's shadow value with its
analysis solution where the memory's changed flag is set (a soft repair). For
each such memory it sets the memory's ``unfused`` bit and clears its changed
flag, so a second Apply never marks a fused repair again. Apply is refused while
any March runs or any ``analysis_busy`` is 1, the chain SIB is open, the load
runs or Program runs. A refused Apply changes nothing. With ``BIRA_EN`` = 0 no
changed flag is ever set, so Apply changes no repair.

Program
~~~~~~~

Program appends one record for each memory whose ``unfused`` bit is set,
encoding that memory's current shadow value. It reads the fuse from the end of
the list to bit 1,023 first. If any bit there is set (an interrupted Program),
it covers the list end up to the last set bit with skip records. It then
checks that the skip records and the new records fit before bit 1,024, and
reports fuse-full without writing anything otherwise. It programs word by
word, and every programmed word is read back, each set bit having to read 1.
The skip records go first, word by word from the last word back to the first,
each word with all its skip bits at once. The new records follow in increasing
memory index, and each new record's start bit is written only after the rest
of the record read back correctly. The bit at the old end of the list (the
first skip record's start bit, or the first new record's when there is no
skip) is written last of all, so the list grows in one step, and an
interrupted Program leaves it as it was. On a mismatch nothing more is
written, so a bit that fails to program never leaves a record with a bad CRC
in the list. On success the ``unfused`` bits clear.

.. list-table:: Program error codes
   :header-rows: 1

   * - Code
     - Meaning
   * - 0
     - none
   * - 1
     - refused, the last load had an error
   * - 2
     - fuse-full, nothing written
   * - 3
     - read-back mismatch
   * - 4
     - refused, ``program_enable`` is 0
   * - 5
     - refused, a March, an analysis (any ``analysis_busy`` 1), Apply, load or
       open chain SIB is in progress

Program with no ``unfused`` bit set ends at once without error, once no
refusal applies.

A refused Program writes nothing and ends at once with its error code. When
a Program ends, ``program_done`` rises and ``program_error`` takes its code;
both hold until the next Program request. ``program_busy`` is 1 from the
request until the end. After a successful Program, ``fuse_used`` is the new end
of the list. After a read-back mismatch, ``fuse_used`` and the ``unfused`` bits
keep their values; a later Program covers the failed bits with skip records,
because six ones written over any bits make a skip record.

Apply and Program are requested by the loader status segment's command bits
or by ``FUSE_CMD`` over APB. A Program from the setup network also needs
``program_enable`` (error 4 otherwise); one from APB needs the key in
``FUSE_CMD`` instead. Requests from both in one cycle count once. When more
than one refusal applies, the lowest of codes 1, 4 and 5 is reported. An Apply
request while Apply runs, or a Program request while Program runs, is ignored
and ends nothing. Apply and Program requested in one cycle run the Apply, and
the Program is refused with error 5.

Program time
~~~~~~~~~~~~

Program blocks every memory until it ends, so we bound its duration. Let the
request act in cycle ``u``, which is the Update-DR cycle of the loader status
segment or the cycle after the access phase of the ``FUSE_CMD`` write.
``program_busy`` is 1 from cycle ``u + 1``. The Program ends in cycle
``u + T``, the first cycle with ``program_busy`` 0 and ``program_done`` 1, and
``IRQ_STATUS.fuse_done`` reads 1 from cycle ``u + T + 1``. A Program that
writes takes these steps:

- It reads the fuse from bit ``F`` to bit 1,023, one bit a cycle.
- The chain turns once to size the new records.
- Each word of skip records is gathered in 32 cycles, then programmed and read
  back.
- The chain turns again and pauses for every program and read-back of the new
  records and their start bits.
- The bit at the old list end is programmed and read back.

While every read returns within ``Lr`` cycles, ``i_otp_ready`` is low for at
most ``W`` cycles after each program and it is high in every cycle in which a
request waits,

``T <= (1024 - F) + 2 (L + 14 r + 25) + k (32 + c) + (w + r + g) c + 2 Lr + 7``,
with ``c = 8 + Lr + W``.

.. list-table:: Terms of the Program time
   :header-rows: 1

   * - Term
     - Meaning
   * - ``F``
     - ``fuse_used`` at the request, the old end of the list.
   * - ``L``
     - Chain length in bits, the sum of the shadow bits of the memory table
       (832 on the default table, 460 on the small one).
   * - ``r``
     - New records, one for each ``unfused`` bit that is set.
   * - ``s``
     - Skip records. With ``b`` the last set fuse bit at or above ``F``,
       ``s = floor((b - F) / 6) + 1``, and 0 when there is no such bit.
   * - ``k``
     - Words of skip records, ``floor((F + 6 s - 1) / 32) - floor(F / 32) + 1``,
       and 0 when ``s`` is 0.
   * - ``g``
     - 1 when ``s`` is above 0, else 0.
   * - ``w``
     - Words touched by the new records, summed over the records. The first
       starts at bit ``F + 6 s`` and each of the others follows the one
       before, in increasing memory index. A record of ``n`` bits from bit
       ``p`` touches ``floor((p + n - 1) / 32) - floor(p / 32) + 1`` words, so
       a word shared by two records counts twice.
   * - ``Lr``
     - OTP read latency, the most cycles from the cycle in which a read is
       taken to its ``i_otp_rvalid`` cycle (at most 8, see OTP timing).
   * - ``W``
     - Ready-low time, the cycles in which ``i_otp_ready`` is low after the
       cycle in which a program is taken, before it is high again.
   * - ``c``
     - Cycles of one OTP program and its read-back.

The term ``(w + r + g) c`` counts a program for every word of every record, one
for each record's start bit and one for the bit at the old list end. Without
skip records that bit is the first record's start bit, which ``g`` takes into
account. An OTP that keeps ``i_otp_ready`` high after a program has ``W`` = 0.
The block then takes the program as done in the cycle after it was taken, and
the bound holds with ``c = 8 + Lr``. Each cycle in which a request waits with
``i_otp_ready`` low at any other time can add one cycle to ``T``, and a read that
returns sooner never adds any. A Program that is refused or ends with an error
ends sooner, and one with no ``unfused`` bit set ends in cycle ``u + 1``.

The bound is close. When every read takes exactly ``Lr`` cycles and
``i_otp_ready`` is low for exactly ``W`` cycles after each program and high at
every other time, ``T`` is the bound less ``min(Lr + 1, 31 - F % 32)`` (less
``Lr + 1`` when ``F`` is 992 or more), and less ``c - 1`` for each word of ``k``
or ``w`` that holds no 1 to program. A record's start bit and bit ``F`` do not
count here, because they are programmed on their own. The Program skips the
program and read-back of such a word.

The bound is largest for an empty list with bits left above it by an
interrupted Program, because a word of skip records costs ``32 + c`` cycles
while a record bit costs nothing beyond the turns of the chain. On the default
table the worst case is ``F`` = 0 with a set bit between bits 582 and 587, so
that 98 skip records cover bits 0 to 587 (words 0 to 18). A record for every
memory follows in bits 588 to 1,019, each with no spare enabled (18 bits, a
shadow register cleared through the chain after Apply). With ``r`` = 24,
``k`` = 19, ``w`` = 36 and ``g`` = 1 the bound is ``4041 + 80 c``. At ``Lr`` = 8
this is 5,641 cycles with ``W`` = 4 and 5,321 cycles with ``W`` = 0, or 88 us
and 83 us at 64 MHz. Word 22 holds only the start bit and three 0 index bits of
the record of memory 8, so this Program takes 5,613 and 5,297 cycles. When
every record has a spare enabled, as Apply leaves them, the bound is at most
5,533 cycles with ``W`` = 4 and 5,209 cycles with ``W`` = 0.

OTP timing
~~~~~~~~~~

A request is taken in a cycle in which ``o_otp_req`` and ``i_otp_ready`` are
both high. The OTP answers a read with ``i_otp_rvalid`` for one cycle, 1 to 8
cycles later. A program request sets the bits that are 1 in ``o_otp_wdata``.
The block issues no new request until the previous read has returned or, for
a program, until ``i_otp_ready`` is high again.

The fuse manager decides each request in the cycle before it raises
``o_otp_req`` and holds the decision in a register, so every request leaves
one cycle later than in release 1.2. The addresses and the order of the
requests are unchanged. The request cycles are:

.. list-table::
   :header-rows: 1

   * - Request
     - Raised in
   * - First read of a load (word 0)
     - cycle 26 of the load
   * - Read of word 1, word 0 returned in cycle t
     - t+2
   * - Any other read after a read returned in cycle t
     - t+2 at the earliest
   * - Read-back of a program word, ``i_otp_ready`` ended the program in
       cycle r
     - r+3
   * - Next program word, its read-back returned in cycle t
     - t+4 at the earliest

The load spends its cycles 0 to 23 clearing its table of records, one memory
a cycle, which also lets a read taken before ``i_rst_n`` return. A decided
request that has not been raised is dropped by ``i_rst_n`` and by a restarted
load, and by nothing else. A change of master and ``i_trst_n`` therefore leave
a running load's requests as they are (a restart only follows a chain SIB
that closes, see Locks, and that SIB is locked while the loader owns the
chain).

With OTP read latency 8 and ``i_otp_ready`` always high, the longest of the
full-fuse images of ``fuse_load_timing`` (``make test``) loads by cycle 1,599
on the default memory table and by cycle 1,257 on the small table of the
tests. How long a load takes depends on the records the fuse holds.

In-system sequencer
-------------------

Software writes the program and result addresses, then sets ``start``. The
sequencer fetches 32-bit commands from the program address, runs them in order
as master of the setup network and the bus, writes the result block and raises
the ``ist_done`` interrupt status bit.

Commands
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Opcode (31:28)
     - Command
     - Header fields
     - Payload
   * - ``0``
     - END
     - none
     - none
   * - ``1``
     - SCAN
     - bit 27 record, bits 15:0 ``n`` (1 to 65,535)
     - ``ceil(n / 32)`` words
   * - ``2``
     - PLAY
     - bits 25:24 lane, bits 23:0 ``m`` (1 or more)
     - ``ceil(m / 2)`` words, ``m`` with both lanes
   * - ``3``
     - WAIT
     - bits 27:0 cycles
     - none
   * - ``4``
     - WAIT_DONE
     - bit 27 logic BIST, bits 26:24 controller mask, bits 23:0 timeout cycles
     - none

- **SCAN** performs Capture-DR, ``n`` shifts and Update-DR on the setup
  network, exactly as the TAP's SETUP DR scan. Scan bit ``i`` is bit
  ``i % 32`` of payload word ``i / 32``, and bit 0 is shifted in first. With
  the record bit set, the bits shifted out are appended to the result block in
  the same packing, starting a new word.
- **PLAY** puts bus words on the lanes given by its lane field (see Bus
  segments). Bits 27:26 are ignored.

  - Lane 0 (``0``) or lane 1 (``1``): ``m`` words on that lane. Word ``2k``
    is bits 15:0 of payload word ``k``, and word ``2k + 1`` its bits 31:16.
    Words go out one per cycle when available, with gaps otherwise. The other
    lane has gaps.
  - Both lanes (``2``): ``m`` words on each lane. Payload word ``k`` gives
    word ``k`` of lane 0 in its bits 15:0 and word ``k`` of lane 1 in its bits
    31:16, in the same cycle. Payload words go out one per cycle when
    available, with a gap on both lanes otherwise. A program pads the shorter
    of two pattern sets with words that an idle node ignores (any word but
    ``START``) after its ``END``, or plays the rest of the longer one with a
    single-lane PLAY.

  Lane 0 is the encoding of release 1.1. Lane 1 and both lanes are allowed in
  parallel mode only. In serial mode, and with ``BUS_SEGMENTS`` = 1, they are
  unknown commands, and lane field ``3`` is an unknown command in every mode.
  An unknown PLAY puts no word on either lane.
- A SCAN after a PLAY starts only after the last PLAY word has left the return
  register, ``latency`` cycles after it entered the input register. In
  parallel mode it waits until the last word of each lane has left its
  segment's return register, so after a PLAY on both lanes the longer of
  ``latency_0`` and ``latency_1`` decides.
- **WAIT** of ``c`` cycles lasts ``c + 1`` cycles, its own included (0 allowed).
- **WAIT_DONE** waits until every selected controller is not busy, has
  ``done`` set and has ``analysis_busy`` 0, and, with bit 27 set, the logic
  BIST is not busy and has ``done`` set. The condition is checked in
  ``timeout + 1`` consecutive cycles, and the run ends with error 4 if it held
  in none of them. A mask of 0 in bits 27:24 ends the wait at once. The
  longest logic BIST run, and a March with pauses longer than about
  ``2^24`` cycles in all, outlast the largest timeout, so a program puts WAITs
  before the WAIT_DONE of such a run.
- An opcode from 5 to 15, a SCAN with ``n`` = 0, a PLAY with ``m`` = 0 and a
  PLAY whose lane field the mode does not allow are unknown commands.

The sequencer owns the setup network from the start of a run to its end,
unless the TAP owns it. Ownership changes close every SIB, so a run starts
from the closed network, and SIBs that it opened close when it ends. During a
PLAY the pin-bus enable is 0, so the input registers take the sequencer's
words.

Reads use INCR bursts of 4-byte beats that never cross a 32-byte boundary, so
a burst has at most 8 beats and never crosses a 4 KB boundary. At most four
read bursts are outstanding, each from the cycle in which its address is
first valid to the cycle in which its last beat is taken, and every burst has
ID 0. Release 1.1 used bursts of up to 16 beats with two outstanding, which
cannot keep up with a PLAY on both lanes. With read latency up to 16 cycles
(from the address handshake to the first beat) and no backpressure on the
read channels, the sequencer reads one beat a cycle. A PLAY then has no gap
after its first word, on either lane. Writes use
INCR bursts with all strobes set and ID 0, and every write response is
checked. Every burst has ``size`` 2 (4 bytes), ``burst`` INCR, ``cache``
``4'b0010`` and ``prot`` ``3'b000``.

The sequencer may fetch ahead past the END command, by at most 128 bytes and
never across a 4 KB boundary that the program itself does not cross. An error
response on a word that the run uses (a command header or its payload before
END) ends the run with error 1, and one on a word fetched ahead and never used
is ignored. The sequencer keeps at most four fetched words and holds
``o_axi_rready`` low while they are unused, so read data may wait in the
interconnect during a long PLAY.

Result block
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - bits 7:0 error code, bit 8 done, bits 31:16 recorded data words
   * - 1
     - byte address of the command that ended the run
   * - 2 on
     - recorded SCAN data

.. list-table:: Sequencer error codes
   :header-rows: 1

   * - Code
     - Meaning
   * - 0
     - none (END reached)
   * - 1
     - AXI read error response
   * - 2
     - AXI write error response
   * - 3
     - unknown command
   * - 4
     - WAIT_DONE timeout
   * - 5
     - preempted by the TAP
   * - 6
     - start refused (locked or not built)

Recorded words go to result address + 8 + 4k, in order. Words 0 and 1 are
written after every recorded word has its response. When the response of the
header arrives, ``busy`` falls, ``done`` rises, ``error`` takes the code and
``ist_done`` is set, in one cycle.

On an abort the outstanding AXI transactions complete before the result
block is written. A write error ends the run with error 2, and the header is
still written; the error is reported in ``IST_STATUS`` and the interrupt,
since the result block itself may be lost.

A start while the TAP owns the network, or while ``lock`` is 1, ends at once
with error 5 or 6: the sequencer writes words 0 and 1 (word 1 being the program
address) and sets ``ist_done``. With ``IST_EN`` = 0, a start sets ``done``,
error 6 and ``ist_done`` without any AXI transfer. When the TAP takes the
network during a run, the sequencer issues no further scan operation or bus
word from the next cycle on, and the run ends with error 5. Word 1 then holds
the address of the command that was running, or of the next command header
when the TAP took the network between commands. Word 0 holds the first cause
that ended a run. A recorded word that was not complete at an abort is
dropped, and the count in word 0 is the number of recorded words written. If
the write of word 0 or 1 itself gets an error response, ``IST_STATUS`` shows
error 2.

Logic BIST
----------

The logic BIST tests the cores without stored patterns. One pseudo-random
pattern generator (PRPG) feeds the 16 scan channels of every selected core, and
one multiple-input signature register (MISR) per core compacts that core's scan
outputs. Software or the tester compares each signature with its golden value,
because the block stores no expected signatures. The unit is configured,
started and read through slots 80 to 82 of the setup network.

Configuration segment
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Description
   * - 31:0
     - ``seed``
     - 0
     - Initial PRPG state. A seed of 0 is refused at start.
   * - 47:32
     - ``length``
     - 0
     - ``L - 1``, shifts per load (L = 1 to 65,536)
   * - 63:48
     - ``patterns``
     - 0
     - ``N - 1``, patterns per run (N = 1 to 65,536)
   * - 71:64
     - ``window``
     - 0
     - Capture window in cycles, counted from the end of a load
   * - 79:72
     - ``cores``
     - 0
     - Core mask, bit ``n`` selects core ``n``

Status segment
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``start``
     - Command. A 1 at Update-DR starts a run.
   * - 1
     - ``busy``
     - A run is in progress.
   * - 2
     - ``done``
     - The last run ended. Cleared when a run starts.
   * - 3
     - ``refused``
     - The last start was refused. Cleared by an accepted start.
   * - 11:4
     - ``overrun``
     - Per core, sticky until the next accepted start. The core missed its
       capture window and ended the run.
   * - 28:12
     - ``loads``
     - Loads completed in the current or last run, 0 to ``N + 1``.

Signature segment
~~~~~~~~~~~~~~~~~

The signature segment (slot 82) is the eight MISRs in series, 256 bits,
shifted in place like the repair chain. Position 0 is bit 0 of core 0's MISR,
and bits ``32n + 31`` to ``32n`` of the segment are core ``n``'s MISR. Reading
the signatures therefore also replaces them with the bits shifted in. The SIB
of slot 82 is locked while ``busy`` is 1 and in the Update-DR cycle of any
start command, accepted, refused or ignored. Like the locked repair-chain SIB
it then captures 0 and closes at Update-DR, so the signatures never shift
during a run.

Stimulus
~~~~~~~~

The PRPG is a 32-bit register ``p``. An accepted start loads ``p`` with
``seed``, and every shift of the run advances it by one step:

``p' = ((p << 1) & 0xFFFFFFFF) ^ (p[31] ? 0x00400007 : 0)``

which is the polynomial ``x^32 + x^22 + x^2 + x + 1``. The phase shifter gives
channel ``i`` (i = 0 to 15) the bit ``p[i] ^ p[i + 7] ^ p[i + 16]``. Shift
``s`` of a run (counted from 0 over all its loads) carries the phase shifter's
output of the state after ``s`` steps from the seed on ``o_core_scan_in`` of
every selected core.

Response
~~~~~~~~

Each core has a 32-bit MISR ``m``. An accepted start clears all eight. In each
shift of loads 2 to ``N + 1`` the MISR of each selected core takes the 16-bit
``d = i_core_scan_out[n]`` of that cycle, the chain outputs before the shift:

``m' = ((m << 1) & 0xFFFFFFFF) ^ (m[31] ? 0x00400007 : 0) ^ d``

with channel ``i`` in bit ``i`` of ``d``. The first load's scan-out is the
chains' unknown content from before the run, so it is never compacted. The
last load unloads the last capture. All 16 inputs are compacted, so the
integration must drive unused ``i_core_scan_out`` channels of a core to a
constant. The MISRs of cores that are not selected stay 0.

Run
~~~

A run is ``N + 1`` loads of ``L`` shifts, one shift per cycle, with a capture
between each pair of loads. Let the start command act at Update-DR in cycle
``u``. Then:

- From cycle ``u + 1``, ``busy`` is 1 and the unit owns the core ports of the
  selected cores. Its outputs are low in that cycle.
- Load ``k`` (k = 1 to ``N + 1``) shifts in cycles ``s_k`` to ``s_k + L - 1``,
  with ``s_1 = u + 2`` (later with the scheduler on, see Power-budgeted
  scheduler). In these cycles ``o_core_scan_en`` and
  ``o_core_shift_en`` are high on every selected core. Let ``e_k = s_k + L``,
  the first cycle after the load.
- After load ``k`` (k up to ``N``) comes the capture. From cycle ``e_k``,
  ``o_core_scan_en`` and ``o_core_shift_en`` are low. Let ``f_k`` be the first
  cycle, ``e_k`` or later, by which the unit has seen every selected core's
  acknowledge low in some cycle from ``e_k`` on. Every selected request rises
  in cycle ``R_k = f_k + 1``. Let ``A_kn`` be the first cycle, ``R_k`` or
  later, in which the unit sees core ``n``'s acknowledge high. Core ``n``'s
  request falls in cycle ``A_kn + 1``, and the next load starts in cycle
  ``s_(k+1) = 1 + max(A_kn)`` over the selected cores.
- The run ends in cycle ``e_(N+1)``: ``busy`` falls, ``done`` rises and every
  core port returns to its node in that cycle.

Each core captures exactly once between two loads. When the acknowledges
respond in time, the run takes

``T = e_(N+1) - u = 2 + (N + 1) L + sum over k = 1 to N of (2 + w_k + d_k)``

cycles, with ``w_k = f_k - e_k`` (the wait for the acknowledges to be low,
0 when they already are) and ``d_k = max(A_kn) - R_k`` (the slowest rising
acknowledge). A clock controller that raises its acknowledge ``a`` cycles
after it first sees the request has ``d_k = a``.

Capture window and overrun
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each capture must finish within ``window`` cycles of the end of its load: a
core has finished when ``A_kn <= e_k + window``. If a selected core has not
finished by the end of cycle ``e_k + window``, the run ends with overrun. The
``overrun`` bit of a core is set when the requests had risen and the core had
not acknowledged. When the requests had not risen, it is set for each core
whose acknowledge had not been seen low since ``e_k``, or for every selected
core when all of them had been seen low (the requests were still to rise). In
cycle ``e_k + window + 1`` every request is low, ``busy`` falls, ``done``
rises and every core port returns to its node, so a run that ends early always
has an ``overrun`` bit set. The run never waits longer, so an acknowledge
stuck high or one that never rises cannot hang it. With ``window`` 0 every
capture overruns.

Start and refusal
~~~~~~~~~~~~~~~~~

A start while ``busy`` is 1 is ignored. A start is refused when ``cores`` is
0, when ``seed`` is 0, or when any selected core's node has ``enable`` 1, has
``busy`` 1, or drives ``o_core_scan_en``, ``o_core_shift_en`` or
``o_core_capture_req`` high in the cycle of the start. The last case covers a
node whose pattern set ended with an unacknowledged capture. With the
scheduler on, a start is also refused when the run weighs more than the
budget. A refused start sets ``refused`` and changes nothing else. An accepted start clears ``done``,
``refused``, ``overrun``, ``loads`` and every MISR.

Core ports
~~~~~~~~~~

Each core's ports are driven by its node, or by the logic BIST from the cycle
after an accepted start up to the end of the run, for the selected cores
only. The select is a register per core. Both sources hold
``o_core_scan_en``, ``o_core_shift_en`` and ``o_core_capture_req`` low when a
core changes hands, so no control output pulses at a switch. While the logic
BIST owns a core, ``o_core_scan_in`` is meaningful only while
``o_core_shift_en`` is high. ``i_core_scan_out`` and ``i_core_capture_ack``
reach both the node and the logic BIST.

While the logic BIST owns a core, that core's node must stay disabled. If the
node is enabled anyway, its outputs do not reach the core, and its status and
the words it returns are unspecified. The run and every signature are not
affected. Scan tests of other cores and March runs can go on during a run.

Configuration written during a run has unspecified effects on the run and
the signatures, and none elsewhere.

Resets
~~~~~~

``i_rst_n`` ends a run, returns every core to its node and clears the
configuration, the status and every MISR. ``i_trst_n`` does not affect the
logic BIST.

Build without the logic BIST
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``LBIST_EN`` = 0 slots 80 to 82 remain in the path as SIBs that capture 0
and never open, so the closed path is the same in every build. Every core
belongs to its node and ``LBIST_STATUS`` reads 0. A WAIT_DONE that selects
the logic BIST never finds it done, so it ends with error 4.

Test-access lock
----------------

The test-access lock keeps a field device's TAP from driving the setup
network or the test bus until the tester proves that it holds the device's
128-bit key. The tester takes a random challenge and answers with its
encryption under PRESENT-128. The sequencer and APB are never locked, so the
key-on self-test runs on a locked device.

Lock states
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - open
     - 0
     - The TAP works as without the lock.
   * - locked
     - 1
     - SETUP and PINBUS act as BYPASS. The TAP never owns the setup network,
       and the input register never takes the pins.
   * - locked out
     - 2
     - As locked, and every verify fails.

After ``i_rst_n`` the state is locked when ``i_auth_enable`` is 1 and open
when it is 0. ``i_auth_enable`` is static. While it is 0 the state is open,
and verify and relock have no effect. ``i_trst_n`` and Test-Logic-Reset do not
change the state, the failure count or the challenge.

Transitions, with the failure count ``failures`` (0 to 3):

- A verify that matches, in the locked state, opens the TAP and clears
  ``failures``.
- A verify that does not match, or finds no ready challenge, increments
  ``failures``. At 3 the state becomes locked out, and it stays so until
  ``i_rst_n``.
- A relock, by the AUTH command or by ``AUTH_CTRL``, turns the open state
  into locked. It leaves locked and locked out as they are. Either route
  discards any challenge, pending, being encrypted or ready, and a nonce
  offered in that cycle is not taken.
- A verify in the open state has no effect.
- A relock in the Update-DR cycle of a verify wins. The state becomes or stays
  locked, the challenge is consumed and ``failures`` does not change.

Entering the locked state
~~~~~~~~~~~~~~~~~~~~~~~~~

In the cycle after the state leaves open, the pin-bus enable is 0 and the TAP
owns nothing, whatever its instruction. If the TAP owned the setup network,
this is a change of master, so every SIB closes. The input register takes the
sequencer's words from then on. A sequence that owns the network is not
affected.

AUTH data register
~~~~~~~~~~~~~~~~~~

The AUTH instruction selects a 72-bit data register, position 0 nearest TDO.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Capture-DR
     - Update-DR
   * - 2:0
     - ``command``
     - 0
     - The command below
   * - 3
     - ``ready``
     - A challenge is ready.
     - ignored
   * - 5:4
     - ``state``
     - Lock state code
     - ignored
   * - 7:6
     - ``failures``
     - Failures in a row
     - ignored
   * - 71:8
     - ``field``
     - The challenge, or the identity (below)
     - The response, for verify

.. list-table:: Commands
   :header-rows: 1

   * - Code
     - Command
     - Action at Update-DR
   * - 0
     - none
     - Nothing.
   * - 1
     - new challenge
     - Discards any challenge, pending or ready, and requests a nonce.
   * - 2
     - read identity
     - The following captures return ``i_auth_id`` in ``field``.
   * - 3
     - verify
     - Compares ``field`` with the encrypted challenge (below).
   * - 4
     - relock
     - Locks the TAP and discards any challenge.
   * - 5 to 7
     - none
     - Nothing.

``field`` captures ``i_auth_id`` after a read-identity command, until the next
new-challenge, verify or relock command of the AUTH register, and the
challenge register otherwise. A relock by ``AUTH_CTRL`` leaves this select as
it is.
The challenge register is 0 after ``i_rst_n``. The register never captures the
encrypted challenge, the key or any cipher state. The AUTH instruction and its
data register work in every lock state.

Challenge
~~~~~~~~~

A new-challenge command at Update-DR in cycle ``u`` raises
``o_auth_nonce_req`` in cycle ``u + 1``. It stays high up to and including
the first cycle ``t`` in which ``i_auth_nonce_valid`` is also high. The nonce
``i_auth_nonce`` is taken at the end of cycle ``t``, and ``o_auth_nonce_req``
is low from cycle ``t + 1``. ``i_auth_nonce_valid`` is ignored while the
request is low. The nonce becomes the challenge, and the unit encrypts it
under ``i_auth_key`` with PRESENT-128, one round per cycle. ``ready`` is 1
from cycle ``t + 33``. Until the nonce arrives, ``ready`` stays 0 and the TAP,
the sequencer and APB carry on as usual. A discarded challenge stays in the
challenge register, and so in ``field``, with ``ready`` 0, until the next
nonce is taken.

The cipher is PRESENT with a 128-bit key, 31 rounds and the final key
addition, as published. The challenge is the 64-bit plaintext, with bit 0 of
``field`` as bit 0 of the cipher state, and ``i_auth_key`` is the key, with
bit 127 as the key register's most significant bit.

Verify
~~~~~~

A verify compares ``field`` with the encrypted challenge in its Update-DR
cycle. It matches when a challenge is ready and the two are equal. Every
verify with a ready challenge consumes it (``ready`` is 0 from the next cycle
on), whether it matches or not, so each challenge allows one attempt. A
verify while a nonce is pending or being encrypted counts as a failure and
leaves that challenge to become ready. The new
state, ``failures`` and ``ready`` hold from the cycle after Update-DR, so the
next Capture-DR returns them.

Resets
~~~~~~

``i_rst_n`` sets the state from ``i_auth_enable``, clears ``failures``,
``ready``, the challenge register and the identity select, and drops
``o_auth_nonce_req``.

Build without the lock
~~~~~~~~~~~~~~~~~~~~~~

With ``AUTH_EN`` = 0 the TAP is always open, AUTH acts as BYPASS,
``o_auth_nonce_req`` is 0, ``AUTH_STATUS`` reads 0 and ``AUTH_CTRL`` writes
are ignored.

Fail-bitmap upload
------------------

The fault records give the repair view of a failing read, which is not enough
for failure analysis. In diagnosis mode every failing read of a diagnosed
controller also becomes a 128-bit fail entry that leaves the block, either on
the test-bus pins or through the sequencer's write channel into a buffer in
system memory. The tester or software rebuilds each memory's bitmap from the
entries. The records still go to the FIFO and the engine, so one run gives
both the repair and the bitmap. The unit is configured and read through
slots 83 and 84 of the setup network, and the memory target through APB.

Fail entry
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 11:0
     - ``sync``
     - ``12'h5A3``
   * - 13:12
     - ``controller``
     - Controller ``c``
   * - 16:14
     - ``slot``
     - Memory slot ``j``, so the memory is ``8c + j``
   * - 20:17
     - ``element``
     - Index in the microcode of the failing read's element (0 to 15),
       pauses counted
   * - 23:21
     - ``operation``
     - Index of the failing read within its element (0 to 5)
   * - 34:24
     - ``row``
     - Row of the read's address, also when a spare row serves it
   * - 37:35
     - ``column``
     - Column of the read's address, its low ``log2(column mux)`` bits
   * - 63:38
     - 0
     -
   * - 127:64
     - ``bits``
     - Read data XOR expected data, bit ``b`` for I/O ``b``, 0 above the
       memory's width

The same packing goes to both targets. On the pins, word ``k`` (k = 0 to 7)
of an entry is bits ``16k+15:16k``, word 0 first, so word 0 carries the sync
field, the controller and the low two bits of the slot. In memory, beat ``k``
(k = 0 to 3) of an entry's burst is bits ``32k+31:32k``.

Entries
~~~~~~~

A read that yields a fault record (see Fault records) yields exactly one entry
when its controller's ``diagnose`` bit is set in the cycle in which the
controller moves the record into its FIFO. The entry has the record's slot and
row. A read repeated by a hold is one read and gives one entry. The element,
operation and column are those of the read that failed, at read latency 1 and
2, whatever operations were issued between that read and the move into the
FIFO.

The entries of one memory leave in the order of its failing reads. Entries of
different memories of a controller, and of different controllers, may
interleave. With no limit reached and no entry dropped by the writer, every
failing read of a diagnosed controller gives exactly one entry on the target.

Configuration segment
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Description
   * - 2:0
     - ``diagnose``
     - 0
     - Bit ``c`` set: controller ``c`` is diagnosed.
   * - 3
     - ``target``
     - 0
     - 0 the pins, 1 the memory buffer
   * - 19:4
     - ``limit``
     - 0
     - Entries per diagnosis run, 0 for no limit

A write of this segment (Update-DR with it in the path) starts a new diagnosis
run. It clears ``uploaded``, ``dropped`` and the count of entries against the
limit. The segment must be written only while every diagnosed controller is
idle and ``empty`` is 1, before and after the write.

Status segment
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``empty``
     - No entry is in the unit: none taken in an earlier cycle is on its way
       from a controller, waiting in an entry register or being sent.
   * - 16:1
     - ``uploaded``
     - Entries that have left the unit in this diagnosis run, saturating at
       65,535. An entry counts when its last word is on the pins, or when the
       writer takes it, whether it writes or drops it.
   * - 32:17
     - ``dropped``
     - Failing reads of diagnosed controllers past the limit in this
       diagnosis run, saturating at 65,535.

The segment has no command bits. After a run with neither count saturated,
``uploaded + dropped`` is the number of failing reads of the diagnosed
controllers.

Limit
~~~~~

With ``limit`` 0 every failing read of a diagnosed controller gives an entry.
Otherwise the first ``limit`` failing reads of the diagnosed controllers in the
diagnosis run give entries, counted over the three controllers together, and
every later one only increments ``dropped``. A read past the limit never waits
for an entry register. When several controllers move failing reads into their
FIFOs in one cycle and fewer entries remain below the limit than there are
reads, the lower controller numbers get them. The count runs on across Marches
until the configuration is written, so a tester that wants a limit per March
writes the configuration before each start.

Upload
~~~~~~

The unit has one entry register per controller. A diagnosed controller moves a
failing read into its FIFO only when the FIFO has room and, for a read below
the limit, its own entry register is free or is emptied in time. The other
controllers do not affect this. One serializer takes the entries of the three
registers in round-robin order, one whole entry at a time, to the target that
``target`` selects, and an entry register is free again once its entry has
left.

**Pins** (``target`` 0). While ``diagnose`` is not 0, the return register
carries the entries instead of the returned stream. ``o_tbus_valid`` is 1
exactly in the eight consecutive cycles of each entry's words and 0 otherwise,
with ``o_tbus_data`` 0. Entries follow each other with or without gaps
between them, never inside one. The nodes keep receiving their input, so a
pattern set may run at the same time, but nothing of the returned stream
reaches the pins. The pins take no backpressure and nothing is dropped. An
entry takes eight cycles, so one controller uploads one entry every 8 cycles,
and with three controllers uploading each gets one out every 24 cycles. The
tester counts valid words in groups of eight from the first valid word after
the configuration write and checks each word 0 for the sync field. The
returned words are unspecified while the configuration segment shifts and in
the two cycles after its Update-DR.

**Memory** (``target`` 1). The returned stream reaches the pins as usual. The
diagnosis writer in the sequencer takes each entry and writes it into the
buffer that APB gives (see Diagnosis writer).

Diagnosis writer
~~~~~~~~~~~~~~~~

The writer decides on the entry that the unit offers whenever it has no write
of its own in flight, so at most one entry is in flight. It writes the entry
when ``FBM_CTRL.enable`` is 1, ``IST_CTRL.lock`` is 0 and ``FBM_WRITTEN`` is
below ``FBM_SIZE``, and otherwise drops it, taking it from the unit at once. A
written entry stays offered by the unit during its burst, and the writer takes
it in the cycle after the address and the last data beat have been accepted.
It goes to
``FBM_BASE + 16 * FBM_WRITTEN`` as one burst of four beats (``len`` 3), with
all strobes set, ID 0, ``size`` 2, ``burst`` INCR, ``cache`` ``4'b0010`` and
``prot`` ``3'b000``. The base is 16-byte aligned, so no burst crosses a 4 KB
boundary, while the buffer itself may. ``FBM_WRITTEN`` counts the entry when
its OKAY response arrives.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Written with an OKAY response
     - ``FBM_WRITTEN`` increments.
   * - Taken with ``FBM_WRITTEN`` equal to ``FBM_SIZE`` (buffer full), enable 1
       and lock 0
     - Dropped. ``FBM_DROPPED`` increments and ``overflow`` is set.
   * - Taken with enable 0 or lock 1
     - Dropped. ``FBM_DROPPED`` increments.
   * - Written with an error response (SLVERR or DECERR)
     - Dropped. ``FBM_DROPPED`` increments, ``error`` is set and enable
       clears, so every later entry is dropped.

A write of ``FBM_CTRL`` with bit 0 set while ``FBM_STATUS.busy`` is 0 clears
``FBM_WRITTEN``, ``FBM_DROPPED``, ``overflow`` and ``error``, so the next entry
goes to the base. ``FBM_DROPPED`` saturates at 65,535. A size of 0 drops every
entry with ``overflow``. ``FBM_STATUS.busy`` is 1 from the cycle after the
writer decides to write an entry up to and including the cycle in which its
response arrives.
``FBM_STATUS.empty`` is the unit's ``empty``. Every entry that the writer takes
counts once, in ``FBM_WRITTEN`` or ``FBM_DROPPED``. Software writes
``FBM_BASE`` and ``FBM_SIZE`` only while enable and ``busy`` are 0.

The writer and the result block share the write channels burst by burst. A
burst's address and its four data beats go out before the other's next burst,
and when both wait they take turns, so an entry waits for at most one result
burst. Responses return in order, and each goes to the burst it answers. An
error response to an entry's burst does not end the sequence, and one to a
result burst ends the run with error 2 and does not affect the writer.

The writer works whether or not a sequence runs. A start, the end of a run,
an abort, a TAP preemption and a WAIT_DONE timeout do not affect it. With
``IST_EN`` = 0 there is no writer. Every memory-target entry is then dropped
at once and counted in ``FBM_DROPPED``, ``FBM_CTRL.enable`` reads 0,
``FBM_WRITTEN`` stays 0 and a write of ``FBM_CTRL`` with bit 0 set still
clears ``FBM_DROPPED``.

End of a diagnosed run
~~~~~~~~~~~~~~~~~~~~~~

A diagnosed controller's ``busy`` falls only after every entry of its run has
left the unit on the pins, or has been taken by the writer and, if written,
has its write response. Reads past the limit do not delay it. ``done``,
``bist_done`` and WAIT_DONE therefore need no new rule, and a program that
reads the buffer after WAIT_DONE finds every entry of the run.

Holds and run time
~~~~~~~~~~~~~~~~~~

A failing read that waits for its entry register pauses the March as a full
FIFO does, and the pause never changes the sequence of accesses. On the pins a
failing read that the FIFO could take waits at most 23 cycles for its entry
register. With the memory target it waits until the writer has taken at most
three more entries, each after one burst and its response, and at most one
result burst before each. A diagnosed March therefore never holds without
bound while the write channel answers.

The ``10 N + 64`` bound applies to a run without failures. A diagnosed run
with failing reads takes longer, about 8 cycles more per entry on the pins
with one controller uploading and 24 with three, and a WAIT_DONE timeout
must allow for the upload.

Resets
~~~~~~

``i_rst_n`` clears the configuration, the counts, every entry register and the
serializer, and the writer's registers. An entry that was being sent is cut
off. ``i_trst_n``, Test-Logic-Reset and a change of master of the setup
network do not affect the unit or the writer.

Build without the fail-bitmap upload
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``FBM_EN`` = 0 slots 83 and 84 remain in the path as SIBs that capture 0
and never open. Failing reads give fault records only, the return register
always carries the returned stream, and ``BUILD.fbm_en`` reads 0. The
writer's registers remain, no entry reaches them and ``FBM_STATUS.empty``
reads 1.

Power-budgeted scheduler
------------------------

The supply grid limits how many memories and cores can be under test at once.
With the scheduler on, each March group and each logic BIST run starts only
when its weight fits in a budget, and the grid never carries more than the
budget allows. The scheduler has four requesters: controllers 0, 1 and 2 and
the logic BIST. In every mask below, bits 0 to 2 are the controllers and bit 3
is the logic BIST. It is configured and read through slots 85 and 86 of the
setup network, and ``SCHED_STATUS`` shows the status fields to software.

Configuration segment
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Description
   * - 4m+3:4m
     - ``collar_weight[m]``
     - 0
     - Weight of collar ``m`` (m = 0 to 23, so controller ``m / 8``, slot
       ``m % 8``)
   * - 96+4n+3:96+4n
     - ``core_weight[n]``
     - 0
     - Weight of core ``n`` (n = 0 to 7) in a logic BIST run
   * - 136:128
     - ``budget``
     - 0
     - The largest running total allowed
   * - 137
     - ``enable``
     - 0
     - 1 schedules every request against the budget. 0 grants every request
       at once.

Status segment
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``cancel``
     - Command. A 1 at Update-DR cancels a logic BIST run that waits (below).
   * - 9:1
     - ``total``
     - The running total, the sum of the granted weights not yet released.
   * - 13:10
     - ``waiting``
     - Requesters with a request not yet granted.
   * - 17:14
     - ``running``
     - Requesters holding a grant, not yet released.
   * - 21:18
     - ``refused``
     - Requesters whose last start was refused for its weight.

Weights
~~~~~~~

A weight is 0 to 15 in any unit the integrator chooses. The weight of a March
group is the sum of the weights of the controller's collars that have
``enable`` 1 and that group number. The weight of a logic BIST run is the sum
of the weights of the cores in ``cores``. Either sum is 0 to 120, and a weight
of 0 always fits. The scheduler reads the weights, the budget and the enable
when it uses them, because the configuration is written only while nothing
waits or runs.

Start check
~~~~~~~~~~~

With ``enable`` 1, a start is refused when the March group or the logic BIST
run that it would make weighs more than the budget. A refused start sets
``refused`` in the unit's status and its bit in the scheduler's ``refused``
mask, and changes nothing else. A run therefore never stops part-way for the
budget. With ``enable`` 0 no start is checked and starts behave as in release
1.1.

A controller checks one group number a cycle. Let its start command act at
Update-DR in cycle ``u``, with the controller idle and the start not refused
for the reasons listed under Controller status segment, which are checked in
cycle ``u`` as before. Then:

- In cycles ``u + 1`` to ``u + 8`` the controller checks groups 0 to 7, group
  ``g`` in cycle ``u + 1 + g``. Groups without an enabled collar weigh 0.
  During these cycles ``busy`` reads 1, ``done`` and ``refused`` read 0, and a
  further start is ignored. The memories stay ready for the system,
  ``analysis_busy`` stays 0 and no analysis test starts.
- If any group weighs more than the budget, the start is refused at the end
  of cycle ``u + 8``. From cycle ``u + 9`` ``busy`` is 0, ``refused`` is 1 and
  ``done``, ``fail`` and ``group`` hold their values from before the command.
  ``bist_done`` is not set.
- Otherwise the start is accepted at the end of cycle ``u + 8``, and the run
  goes on exactly as a release 1.1 run whose start acted in cycle ``u + 8``,
  except that each group waits for its grant.

Because ``busy`` is 1 from cycle ``u + 1``, WAIT_DONE cannot pass during the
check. The logic BIST is checked in the cycle of its start, with the other
refusal reasons (see Start and refusal), so a refused logic BIST start
behaves exactly as in release 1.1.

The ``refused`` mask bit of a controller clears when a start command acts on
the idle controller and is set when the start is refused for weight at the end
of its check. The logic BIST's bit takes the result of the weight check at
every start that is not ignored, so it is 1 after a start whose run weighs more
than the budget, whatever other reason also refused it. A start that is
ignored, and a cancel, leave the mask as it is.

Requests and grants
~~~~~~~~~~~~~~~~~~~

A controller requests a grant before each group, and the logic BIST requests
one for its run. Each requester has at most one request or grant at a time.

- A controller makes its first request two cycles after its start is
  accepted (cycle ``u + 10`` with ``enable`` 1, ``u + 2`` with ``enable`` 0),
  and the request for each later group in the cycle after the last macro
  access of the group before, or after its trailing pauses (see Pauses). Let
  ``G`` be the cycle of the grant. The group's first macro access is in cycle
  ``G + 2``, plus the ``D`` of its leading pauses, or later if the fault FIFO
  pauses the controller.
- The logic BIST requests after an accepted start, in cycle ``u + 10`` with
  ``enable`` 1 and in cycle ``u + 1`` with ``enable`` 0, ``u`` being the
  cycle of its start. With ``enable`` 1, a controller started by the same
  Update-DR makes its first request in the same cycle. From cycle ``u + 1``
  until its grant the logic BIST is busy, owns its cores and holds their
  control outputs low.
  Load 1 starts in cycle ``s_1 = G + 1``, and the run-time formula of the
  logic BIST gains ``G - u - 1`` cycles.

With ``enable`` 1, a request made in cycle ``t`` waits from cycle ``t + 1``
(its ``waiting`` bit reads 1). Waiting requests are kept in the order in
which they were made, and requests made in one cycle in the order controller
0, 1, 2, logic BIST. In each cycle only the first waiting request can be
granted, and it is granted when ``total + weight <= budget`` with the
``total`` of that cycle. So at most one request is granted a cycle, the first
grant comes in cycle ``t + 1`` at the earliest, and a waiting request that does
not fit holds back every request behind it, whatever their weights.

With ``enable`` 0, every request is granted in the cycle in which it is made,
several in one cycle if need be. Every cycle count of release 1.1 then holds,
for March runs and for logic BIST runs alike.

A grant stores the request's weight for its requester. The requester's
``running`` bit reads 1 from cycle ``G + 1`` until the release, and ``total``
is the sum of the stored weights of the running requesters. This holds for
both values of ``enable``.

Release
~~~~~~~

A controller releases the weight of a group when the group's last macro
access is issued. For a last access in cycle ``x``, the ``running`` bit and
``total`` drop in cycle ``x + 2``. A group keeps its weight through the pauses
between its access elements, and releases it before its trailing pauses. The logic BIST releases the weight of a run
when the run ends, and the ``running`` bit and ``total`` drop in the cycle in
which its ``busy`` falls, whether the run completed or ended with overrun. A
grant in the cycle before the drop still sees the higher total. Each grant is
released exactly once, and the total never depends on configuration written
after the grant.

Timing with a budget that never binds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``enable`` 1 and a budget at least the sum of every weight in use, the
first waiting request is granted in every cycle. A request made in cycle
``t`` is then granted in cycle ``t + 1 + a``, where ``a`` is the number of
requests ahead of it that are still waiting in cycle ``t + 1``. One Update-DR
that starts the three controllers and the logic BIST gives four requests in
cycle ``u + 10``, granted in cycles ``u + 11`` to ``u + 14``, and no grant
comes more than four cycles after its request. The wait lies between groups,
so the ``10 N + 64`` bound of a March C- group still holds.

.. list-table:: Cycles after a start at Update-DR in cycle ``u``, nothing failing
   :header-rows: 1

   * - Event
     - ``enable`` 0
     - ``enable`` 1
   * - Controller ``busy`` rises
     - ``u + 1``
     - ``u + 1``
   * - Controller start accepted or refused for weight (end of cycle)
     - ``u``
     - ``u + 8``
   * - First request of a controller
     - ``u + 2``
     - ``u + 10``
   * - Request of the logic BIST
     - ``u + 1``
     - ``u + 10``
   * - Grant ``G``
     - the request's cycle
     - the request's cycle + 1 at the earliest
   * - First macro access of a group
     - ``G + 2``
     - ``G + 2``
   * - First shift of a logic BIST run
     - ``G + 1``
     - ``G + 1``

Cancel
~~~~~~

A cancel ends a logic BIST run that is busy and not yet granted. It comes from
the ``cancel`` command bit at Update-DR, or from a write of 1 to
``SCHED_CTRL.cancel``, which acts in the cycle after the write's access phase.
A cancel that acts in cycle ``c`` withdraws the request, if one was made, and
from cycle ``c + 1`` the logic BIST has ``busy`` 0, ``refused`` 1 and
``done`` 0, every core is back with its node, and ``lbist_done`` is set. The
overrun bits, ``loads`` and the signatures keep the values that the accepted
start gave them (all 0). A WAIT_DONE that selects the logic BIST does not pass
after a cancel.

A cancel in the cycle of the logic BIST's grant has no effect, and neither has
a cancel while the logic BIST is idle or running. Controllers' requests cannot
be cancelled.

Progress
~~~~~~~~

Every weight fits in the budget on its own, because the start check has
refused the others. The first waiting request is therefore granted at the
latest in the first cycle in which nothing is running. If every grant is
released within ``D`` cycles (from ``G`` to the cycle in which its ``running``
bit drops), a request is granted within ``3 D + 1`` cycles of being made,
because at most three tests can be granted before it.

A March group releases its weight within a bounded time as long as its fault
FIFO drains, which the analysis engine always does and which a fail log does
when it is popped. A logic BIST run ends within its window rule. A log-only
group whose FIFO is full and never popped holds its weight for ever, and
requests behind it wait. A waiting logic BIST run can then be cancelled.

Resets and configuration changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``i_rst_n`` clears the configuration, every request, grant and mask, and ends
every run. ``i_trst_n`` does not affect the scheduler.

Configuration written while any request waits or any requester runs is not
allowed, and its effect on the scheduler is unspecified. The ``total`` stays
the sum of the stored weights, so it never goes below 0, and nothing outside
the scheduler and the waiting requesters is affected.

Build without the scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``SCHED_EN`` = 0 slots 85 and 86 stay in the path as SIBs that capture 0
and never open. Every request is granted in the cycle in which it is made, no
start is checked, ``SCHED_STATUS`` reads 0 and ``SCHED_CTRL`` writes are
ignored.


APB registers
-------------

Registers are 32 bits at word addresses. An access to an unmapped address,
or to an address that is not a multiple of 4, completes with
``o_apb_pslverr``. The key in ``FUSE_CMD`` gates both Apply and Program. Reserved bits read 0. ``o_apb_pready`` is
high in the access phase except during reset. The C header ``include/shk_regs.h``
gives this map to software.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - ``0x000``
     - ``BUILD``
     - RO
     - 0 ``ist_en``, 1 ``bira_en``, 2 ``compare_en``, 3 ``lbist_en``,
       4 ``auth_en``, 5 ``fbm_en``, 6 ``sched_en``, 7 ``segments``,
       15:8 ``latency``, 23:16 ``latency1``
   * - ``0x004``
     - ``IST_CTRL``
     - RW
     - 0 ``start`` (write 1, reads 0), 1 ``lock`` (write 1 sets, only
       ``i_rst_n`` clears)
   * - ``0x008``
     - ``IST_STATUS``
     - RO
     - 0 ``busy``, 1 ``done``, 15:8 ``error``
   * - ``0x00C``
     - ``IST_PROG_ADDR``
     - RW
     - 31:2 program address, 1:0 read 0, 0 after reset
   * - ``0x010``
     - ``IST_RESULT_ADDR``
     - RW
     - 31:2 result address, 1:0 read 0, 0 after reset
   * - ``0x014``
     - ``IRQ_STATUS``
     - W1C
     - 0 ``ist_done``, 1 ``bist_done``, 2 ``fuse_done``, 3 ``lbist_done``
   * - ``0x018``
     - ``IRQ_ENABLE``
     - RW
     - 3:0, one per status bit
   * - ``0x020``
     - ``FUSE_STATUS``
     - RO
     - 0 ``load_busy``, 1 ``load_done``, 2 ``load_error``, 3 ``apply_busy``,
       4 ``program_busy``, 5 ``program_done``, 8:6 ``program_error``,
       26:16 ``fuse_used``
   * - ``0x024``
     - ``FUSE_CMD``
     - WO
     - 0 ``apply``, 1 ``program`` (acts only with 31:24 = ``0xA5``)
   * - ``0x028``
     - ``UNFUSED``
     - RO
     - 23:0, one per memory
   * - ``0x030 + 4c``
     - ``BIST_STATUS[c]``
     - RO
     - 0 ``busy``, 1 ``done``, 9:2 ``fail``, 10 ``refused``,
       11 ``analysis_busy``, 12 ``pausing``
   * - ``0x040``
     - ``NODE_STATUS``
     - RO
     - 7:0 ``fail``, 15:8 ``overrun``, 23:16 ``framing``, 31:24 ``split``
   * - ``0x044``
     - ``LBIST_STATUS``
     - RO
     - 0 ``busy``, 1 ``done``, 2 ``refused``, 15:8 ``overrun``
   * - ``0x048``
     - ``AUTH_STATUS``
     - RO
     - 1:0 ``state``, 3:2 ``failures``, 4 ``ready``
   * - ``0x04C``
     - ``AUTH_CTRL``
     - WO
     - 0 ``relock`` (write 1)
   * - ``0x050``
     - ``FBM_CTRL``
     - RW
     - 0 ``enable`` (diagnosis writer)
   * - ``0x054``
     - ``FBM_BASE``
     - RW
     - 31:4 buffer base, 3:0 read 0
   * - ``0x058``
     - ``FBM_SIZE``
     - RW
     - 15:0 buffer size in entries
   * - ``0x05C``
     - ``FBM_WRITTEN``
     - RO
     - 15:0 entries written
   * - ``0x060``
     - ``FBM_DROPPED``
     - RO
     - 15:0 entries dropped by the writer, saturating
   * - ``0x064``
     - ``FBM_STATUS``
     - RO
     - 0 ``overflow``, 1 ``error``, 2 ``busy``, 3 ``empty``
   * - ``0x068``
     - ``SCHED_STATUS``
     - RO
     - 8:0 ``total``, 19:16 ``waiting``, 23:20 ``running``, 27:24 ``refused``
   * - ``0x06C``
     - ``SCHED_CTRL``
     - WO
     - 0 ``cancel`` (write 1)
   * - ``0x080 + 4m``
     - ``REPAIR_STATUS[m]``
     - RO
     - 1:0 status, 2 changed, 3 unfused
   * - ``0x100 + 8c``
     - ``FAILLOG_HEAD[c]``
     - RO
     - 0 valid, 27:1 head record, 31:28 count
   * - ``0x104 + 8c``
     - ``FAILLOG_POP[c]``
     - WO
     - 0 ``pop``, removes the head record if there is one

``BUILD.segments`` is 1 when ``BUS_SEGMENTS`` is 2. ``BUILD.latency`` and
``BUILD.latency1`` read the latency fields of the global segment and of slot
87. ``bist_done`` is set in the cycle after a controller's ``busy`` and
``analysis_busy`` are both 0 for the first time after a run, so its results are
final. ``fuse_done`` is set when the load, Apply or Program ends, refused ones
included. ``lbist_done`` is set in the cycle in which a logic BIST run ends
(``busy`` falls) and in the cycle after a refused start. A write of 1 to an ``IRQ_STATUS`` bit clears it unless the hardware
sets it in the same cycle. ``REPAIR_STATUS`` reads the analysis result of the
memory's slot, status 3 with ``BIRA_EN`` = 0. Writes to read-only registers are
ignored and reads of write-only registers return 0, without error.
``i_apb_pstrb`` and ``i_apb_pprot`` are ignored. ``IST_CTRL.start`` while busy is ignored, and
while locked, not built or while the TAP owns the network it ends the run at
once with error 6 or 5.

Contention
----------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - TAP and sequencer on the setup network
     - The TAP wins. A running sequence ends with error 5 and every SIB
       closes.
   * - TAP opens the chain SIB during a load, Apply, Program or March, or
       while any ``analysis_busy`` is 1
     - Refused. The SIB stays closed and reads back closed.
   * - March start while the chain SIB is open or the loader owns the chain
     - Refused, ``refused`` set.
   * - March start with no access element from 0 to ``last``
     - Refused, ``refused`` set. The scheduler sees no request.
   * - Apply or Program during a March, or with the chain SIB open
     - Refused (Program error 5; Apply does nothing and sets no bit).
   * - Program requested during Apply or the load
     - Refused with error 5.
   * - APB W1C write and a hardware set of the same ``IRQ_STATUS`` bit in one
       cycle
     - The bit stays set.
   * - Fail-log pop from the setup network and from APB in one cycle
     - One record is removed.
   * - Two collars fail in the same cycle
     - Both records are kept. The arbiter takes them in successive cycles and
       the March pauses as needed.
   * - A status counter changes in the Capture-DR cycle
     - The value from the start of the cycle is captured.
   * - System access in a cycle with ``o_mem_ready`` low
     - Dropped.
   * - Configuration write while the unit is busy
     - Not allowed. Its effect on that unit is unspecified; nothing else is
       affected.
   * - Pin-bus enable set while the sequencer plays, on one lane or both
     - The sequence ends with error 5, and from the next cycle the input
       registers take the pins (both pin pairs in parallel mode).
   * - ``i_trst_n`` during the fuse load
     - No effect on the load. The chain SIB cannot be open then.
   * - March start while the controller's ``analysis_busy`` is 1
     - Refused, ``refused`` set.
   * - Apply while any ``analysis_busy`` is 1
     - Refused, nothing changes.
   * - Program while any ``analysis_busy`` is 1
     - Refused with error 5.
   * - Apply or Program requested over APB and the setup network in one cycle
     - One Apply or one Program runs.
   * - Record of a memory slot that is being written by the engine
     - Taken in the next cycle, against the updated candidates.
   * - Apply clears a changed flag in the cycle in which a record of the same
       slot updates it
     - The record's result wins.
   * - Sequencer start while ``lock`` is 1 and the TAP owns the network
     - Error 6.
   * - Logic BIST start while a selected core's node is enabled, busy or
       drives a core control output high, or with ``cores`` or ``seed`` 0
     - Refused, ``refused`` set.
   * - Logic BIST start while a run is busy
     - Ignored.
   * - Requests of several requesters made in one cycle, ``enable`` 1
     - Granted one a cycle, from the next cycle, in the order controller 0,
       1, 2, logic BIST, each when it fits.
   * - Release and grant in one cycle
     - The grant is decided on the total before the release. Both act at the
       end of the cycle.
   * - A controller's release of one group and its request for the next in
       one cycle
     - Both act. The request waits like any other.
   * - Cancel in the cycle of the logic BIST's grant
     - The grant wins. The run goes on and the cancel has no effect.
   * - Cancel while the logic BIST is idle or running, or from APB and the
       status segment in one cycle
     - No effect, or one cancel.
   * - Start refused for weight while other requests wait
     - Refused, ``refused`` and the mask bit set. The waiting requests and
       their order do not change.
   * - Light request made after a waiting heavy one that does not fit
     - It waits behind the heavy one, whatever its weight.
   * - Scheduler configuration written while a request waits or a requester
       runs
     - Not allowed. Its effect on the scheduler is unspecified, and the total
       never goes below 0.
   * - Controller start while its start check runs
     - Ignored.
   * - Node enabled while the logic BIST owns its core
     - The node's outputs do not reach the core, and its status and returned
       words are unspecified. The run is not affected.
   * - Scan stream on other cores, or a March, during a logic BIST run
     - Both go on, neither affects the other.
   * - Signature SIB opened while a logic BIST run is busy
     - Refused. The SIB stays closed and reads back closed.
   * - Relock (AUTH command or ``AUTH_CTRL``) in the Update-DR cycle of a
       verify
     - The relock wins. The TAP is locked, the challenge consumed, and
       ``failures`` unchanged.
   * - Relock or lock-out while the TAP owns the network or the pin bus
       streams
     - The pin-bus enable clears, the TAP owns nothing from the next cycle,
       every SIB closes and the pins are ignored.
   * - Relock while a sequence owns the network
     - The sequence goes on.
   * - Repair-chain SIB closed by a change of master (``i_trst_n``,
       Test-Logic-Reset, relock, end or abort of a sequence)
     - The fuse load restarts, and every memory is held until it ends.
   * - New challenge while a nonce is pending, being encrypted or ready
     - The old challenge is discarded and a new nonce requested.
   * - New challenge in the cycle in which a pending nonce is offered
     - That nonce is not taken. The request stays high from the next cycle
       and takes the next nonce offered.
   * - Failing reads of several diagnosed controllers moved into their FIFOs
       in the cycle in which the limit is reached
     - The lower controller numbers get the entries left below the limit.
       The other reads increment ``dropped`` and give no entry.
   * - Limit 0
     - No limit. Every failing read of a diagnosed controller gives an entry.
   * - Fault FIFO full while a diagnosed controller's entry waits
     - The failing read waits for both. The March pauses as needed.
   * - Error response to an entry's burst while result-block bursts share the
       write channel
     - ``error`` is set and enable clears. The entry and every later one are
       dropped. The sequence and its result block go on.
   * - Error response to a result burst while the writer works
     - The run ends with error 2. The writer is not affected.
   * - Fail-bitmap configuration written (target, ``diagnose`` or ``limit``
       changed) while a diagnosed controller is busy or ``empty`` is 0
     - Not allowed. The entries and counts of that run are unspecified. Every
       entry still leaves within its bound, and the March, its records and
       the engines are not affected.
   * - ``FBM_CTRL`` written with enable 0 while ``FBM_STATUS.busy`` is 1
     - The entry in flight completes and counts. Later entries are dropped.
   * - ``FBM_CTRL`` written with bit 0 set while ``FBM_STATUS.busy`` is 1
     - Enable is set. The counts and flags are not cleared, because the
       address of the burst in flight depends on ``FBM_WRITTEN``.
   * - TAP preemption, end of a sequence or sequencer lock while the writer
       works
     - The writer goes on. With the lock set, entries taken from then on are
       dropped.
   * - ``i_trst_n`` or Test-Logic-Reset during an upload
     - No effect. The entry in progress completes.
   * - Bus segment slot written while a node is busy, a PLAY runs or a valid
       word is on the bus
     - Not allowed. The words on the bus, the returned streams and the
       results of every node are unspecified until each node's configuration
       is written again. Nothing else is affected.
   * - PLAY on lane 1 or both lanes in serial mode or with ``BUS_SEGMENTS``
       = 1, or with lane field 3
     - Unknown command. The run ends with error 3 and no word of the PLAY
       reaches either lane.
   * - Words on pin pair 1 in serial mode, or while the pin-bus enable is 0
     - Ignored. In serial mode ``o_tbus1_data`` and ``o_tbus1_valid`` stay 0.
   * - Words on pin pair 0 and pin pair 1 in one cycle in parallel mode
     - Each segment takes its own word, and neither affects the other.
   * - Fail-bitmap upload to the pins while segment 1 streams in parallel
       mode
     - The entries replace only the words returned on pin pair 0. Segment 1
       and pin pair 1 are not affected.

Analysis engine unit
--------------------

The analysis engine (``shk_bira_engine``) has a testbench of its own, so its
ports are given here. It runs the rules of the redundancy analysis for the
eight slots of one controller and knows nothing of memory sizes.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``i_rst_n``
     - in
     - 1
     - Clock and synchronous reset. After reset every status is 3.
   * - ``i_start``
     - in
     - 1
     - A test starts, for one cycle, with no record in the engine and none
       offered.
   * - ``i_start_slots``
     - in
     - 8
     - Slots that start a test with ``i_start``.
   * - ``i_shadow``
     - in
     - 8 x 38
     - Each slot's current shadow value in repair value format. It is the
       starting value of the slot's test and the solution of a clean slot,
       and it must hold from ``i_start`` until ``o_busy`` is 0 after the
       slot's last record.
   * - ``i_record``
     - in
     - 27
     - Fault record, slot in bits 26:24.
   * - ``i_record_valid``
     - in
     - 1
     - A record is offered. It is taken at the end of a cycle in which
       ``o_record_ready`` is also high.
   * - ``o_record_ready``
     - out
     - 1
     - High in every cycle outside reset. Records of one slot may come in
       consecutive cycles.
   * - ``o_busy``
     - out
     - 1
     - A taken record is not yet in the results.
   * - ``o_status``
     - out
     - 8 x 2
     - Status per slot, final for every taken record once ``o_busy`` is 0.
   * - ``o_changed``
     - out
     - 8
     - Changed flag per slot.
   * - ``i_clear_changed``
     - in
     - 8
     - Clears the changed flags of the slots set, for one cycle.
   * - ``i_solution_slot``
     - in
     - 3
     - Slot whose solution ``o_solution`` shows.
   * - ``o_solution``
     - out
     - 38
     - Solution of ``i_solution_slot`` in repair value format. It is valid in
       the second cycle after ``i_solution_slot`` is set, while ``o_busy`` is
       0 and no record is offered in the cycles between.

