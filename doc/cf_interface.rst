Kigoma-DBF color-flow processor specification
=============================================

The color-flow processor takes I/Q beats in the receive slice's output
format, stores each ensemble of firings, removes clutter along slow time with
a programmable matrix filter, forms the lag-zero and lag-one
autocorrelations, sums them over a few gates in depth, and delivers
velocity, power and variance for every gate. It is usable alone, with no
slice and no transmit sequencer. The top module is ``kdb_cf``. The register
map is in :doc:`cf_registers` and the arithmetic of every output bit in
:doc:`cf_datapath`.

Clock and reset
---------------

The block has one clock (``clk``, 400 MHz, the slice's clock) and one
asynchronous active-low reset (``rst_n``), asserted at once and released
through a two-stage synchronizer. While the block is in reset
``s_axis_tready``, ``m_axis_tvalid``, ``s_apb_pready`` and ``irq`` are low.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 12
     - Byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - Write strobes, all four must be set
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1
     - Completion and error
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - Input handshake
   * - ``s_axis_tdata``
     - in
     - 32
     - I in bits 15:0, Q in bits 31:16, signed
   * - ``s_axis_tid``
     - in
     - 2
     - Beam
   * - ``s_axis_tuser``
     - in
     - 2
     - Bit 0 on a beam's first beat of a line, bit 1 the line mark on its
       last beat
   * - ``s_axis_tlast``
     - in
     - 1
     - A beam's last beat of a line
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - Output handshake
   * - ``m_axis_tdata``
     - out
     - 64
     - Velocity, power, variance and flags of one gate
   * - ``m_axis_tid``
     - out
     - 5
     - Slot s = l·B + b
   * - ``m_axis_tuser``
     - out
     - 2
     - Bit 0 on a slot's first gate, bit 1 on the first beat of an
       ensemble
   * - ``m_axis_tlast``
     - out
     - 1
     - A slot's last gate
   * - ``irq``
     - out
     - 1
     - Any flag set whose ``IRQ_MASK`` bit is set
