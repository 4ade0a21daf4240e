.. ============================================================================
.. ak_cfg.rst : configuration unit
.. ============================================================================

=================================
ak_cfg Configuration Unit
=================================

1 Design
========

ak_cfg is the APB4 subordinate of the block. It decodes the 20-bit address
map, passes ITCM and DTCM accesses to the controller's debug port and bank
accesses to the debug scalar port of ak_mem, and serves the register space.
The global, interrupt and breakpoint registers are held in ak_cfg
(``ak_cfg_regs``). The other register ranges are forwarded on word buses to
their owners, which are ak_sched, ak_dfe and ak_mem. The controller reaches the
register space through its own word bus, and the two requesters share one
register engine. The register map is given in the register document.

2 Ports
=======

All ports are synchronous to ``i_clk``. The APB ports are those of the top
level. Types are from ``ak_pkg``.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous active-low reset
   * - ``i_apb_*``, ``o_apb_*``
     - in, out
     - APB4
     - APB4 subordinate, ``pprot`` ignored
   * - ``i_ctl_reg_req``, ``o_ctl_reg_rsp``
     - in, out
     - ``bus_req_t``, ``bus_rsp_t``
     - Controller register window, full 20-bit address
   * - ``o_tcm_req``, ``i_tcm_rsp``
     - out, in
     - ``bus_req_t``, ``bus_rsp_t``
     - ITCM and DTCM through the controller debug port
   * - ``o_bank_req``, ``i_bank_rsp``
     - out, in
     - ``scalar_req_t``, ``scalar_rsp_t``
     - Banks through the ak_mem debug scalar port, ``debug`` = 1
   * - ``o_sched_req``, ``i_sched_rsp``
     - out, in
     - ``bus_req_t``, ``bus_rsp_t``
     - Context, group and timer registers
   * - ``o_dfe_req``, ``i_dfe_rsp``
     - out, in
     - ``bus_req_t``, ``bus_rsp_t``
     - Capture channel registers
   * - ``o_mem_req``, ``i_mem_rsp``
     - out, in
     - ``bus_req_t``, ``bus_rsp_t``
     - Bank registers
   * - ``i_time``
     - in
     - ``[32]``
     - Time from ak_sched, read as ``TIME``
   * - ``i_sched_irq``
     - in
     - ``[6]``
     - Interrupt status pulses from ak_sched
   * - ``i_sched_quiet``
     - in
     - logic
     - ak_sched has no job outstanding and no abort
   * - ``i_dfe_overflow``
     - in
     - logic
     - Pulse when a capture channel drops samples
   * - ``i_dma_idle``
     - in
     - logic
     - The DMA unit has no AXI burst offered or outstanding (ak_dma
       ``o_axi_idle``)
   * - ``o_dma_stop``
     - out
     - logic
     - ``CTRL.DMA_STOP``
   * - ``o_post_mask``
     - out
     - ``[8]``
     - One-cycle pulse of the ``POST`` bits to ak_sched
   * - ``o_bp``
     - out
     - ``bp_cfg_t``
     - Breakpoints to the controller
   * - ``o_irq``
     - out
     - logic
     - Interrupt line

3 Operation
===========

3.1 APB transfers
-----------------

A transfer starts in the first cycle of its access phase. ak_cfg decodes the
address, then waits for the selected memory or register owner and completes
the transfer with ``PREADY`` for one cycle. Every transfer has wait states.
The table gives the shortest transfers, counted in cycles of the access phase
including the one with ``PREADY``.

.. list-table:: Shortest APB transfers
   :header-rows: 1

   * - Target
     - Cycles
   * - Error found by decode
     - 2
   * - Global or breakpoint register
     - 4
   * - Forwarded register, owner answering one cycle after taking it
     - 6
   * - ITCM read, idle block
     - 6
   * - ITCM write, idle block
     - 5
   * - DTCM read, idle block
     - 6
   * - DTCM write, idle block
     - 5
   * - Bank read, idle block
     - 8
   * - Bank write, idle block, full strobes
     - 6

Decode errors are an address not a multiple of four and an unmapped address.
Inside the register space, an unlisted range or offset, a write to a
read-only register and a write with a byte strobe clear are also errors. The
owners of forwarded ranges answer an error for their own unlisted offsets and
read-only registers, and ak_cfg returns it as ``PSLVERR``. A bank access that
ak_mem denies, and a TCM access answered with an error, complete with
``PSLVERR``. Writes to ITCM, DTCM and banks take any strobe. A read with an
error returns zero, and ``PRDATA`` is zero on every write.

3.2 Register engine
-------------------

One register access is served at a time. When the engine is free and the
controller presents a request, the controller's request is taken, and an APB
access waits. An APB access that has waited through a controller access is
taken before the controller's next request, so a controller that accesses
registers back to back cannot hold APB off for more than one access. A local register access is answered in the cycle after it is
taken. A forwarded access is held on the owner's port until the owner is
ready and answered in the cycle after the owner's ``rvalid``. The owner of a
forwarded register takes an APB write at the third rising edge before the
edge at which ``PREADY`` is sampled high. The controller
window gets exactly one ``rvalid`` for each request it handed over, with
``err`` set under the same rules as ``PSLVERR``.

The scheduler, the front end and ak_mem are ready in every cycle, so a
controller write that is forwarded to one of them is taken by its owner in
the cycle after the engine takes it. The store's retire record (interface
specification, section 10) appears exactly five cycles after the cycle in
which the owner takes the write, and the register holds the new value from
the fourth cycle before that record. Waits for the engine come before the
engine takes the request and do not change these figures. The top-level
testbench checks the five cycles on every such write
(``make test TESTS='top_*'``).

3.3 Interrupts
--------------

``IRQ_STATUS`` collects one-cycle pulses from ak_sched (ABORT, MISS, FAULT,
DEBUG), the capture overflow pulse and writes of ``IRQ_SET``. A bit set in the
same cycle in which a W1C write clears it stays set. ``o_irq`` is the OR of
``IRQ_STATUS & IRQ_ENABLE`` and comes from flip-flops.

3.4 Run control
---------------

The context commands of ``CTX_CTRL`` (START, HALT, RESUME, STEP) are
forwarded to ak_sched, which applies them in the order of the register map.
A debugger that writes HALT and then RESUME before the halt has been taken
finds the context running on, because RESUME withdraws a pending halt
(register map, section 3). The breakpoints are held here and compared by the
controller.

3.5 Reset
---------

During reset, and in the cycle in which reset is sampled low, ``PREADY`` is
low, every window request is low, the controller window is neither ready nor
answering, ``POST`` pulses are low and ``o_irq`` is low, so no transfer is
taken or completed. A transfer
in flight when reset is asserted is dropped. An access phase that is still
presented when reset ends is started in the first cycle after reset, and an
APB setup phase presented in that cycle completes normally.

4 Verification
==============

The unit testbench (``dv/unit/cfg``) drives ak_cfg with an APB manager that
checks the protocol, a controller window driver, and stand-ins for every
window that answer after random delays. Every test has a cycle watchdog. The
tests are listed in ``dv/tests/lists/cfg.list`` and run with
``make test TESTS='cfg_*'``.

.. list-table:: Configuration unit tests
   :header-rows: 1

   * - Test
     - Checks
   * - ``errors``
     - every ``PSLVERR`` case of the register map, errors returned by the
       owners and by ak_mem, the reserved DMA range
   * - ``windows``
     - random reads and writes, with strobes where allowed, to ITCM, DTCM,
       banks and the forwarded register ranges, against a memory model
   * - ``irq``
     - status sources, ``IRQ_SET``, W1C, enable, ``o_irq``, a source beside a
       clearing write, DMA stop, breakpoint export, ``POST``, ``TIME``
   * - ``shared``
     - the controller window and APB on the register space at once, and APB
       progress beside a controller that requests every cycle
   * - ``reset``
     - reset during an APB and a controller access, nothing taken in reset,
       ``PREADY`` and ``o_irq`` low in the cycle reset is sampled, an access
       in the first cycle after reset
   * - ``reset_one``
     - a reset of one cycle during an APB and a controller access with every
       interrupt source high, driven once just after the rising edge and once
       at the falling edge, then an access in the first cycle after it
   * - ``regs_header``
     - the C register header compiles for the controller and matches the
       register map at sample offsets
