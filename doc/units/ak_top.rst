.. ============================================================================
.. ak_top.rst : top level datasheet
.. ============================================================================

=================================
ak_top Top Level
=================================

1 Design
========

ak_top connects the controller, the scheduler, the configuration block, the
data memory with its crossbar, the two MAC clusters, the ALU cluster, the
Viterbi decoder, the bit accelerator, the DMA unit and the front end. Every
port of a unit is connected by name to one signal of the top level. The top
level holds no logic of its own.

The block diagram below shows the main paths.

.. code-block:: text

                 APB4                               sample ports   gain
                  |                                      |           ^
                  v                                      v           |
             +---------+  register buses  +---------+  +---------------+
             | ak_cfg  |----------------->| ak_sched|  |    ak_dfe     |
             |         |<-----------------|         |  | two channels  |
             +---------+                  +---------+  +---------------+
              |  |   |  tcm debug          ^   |  kill,     |  capture
              |  |   +------------+        |   |  rearm,    |  writes,
              |  |                v        |   v  events    |  ownership
              |  |            +--------------------+        |
              |  +----------->|       ak_ctl       |        |
              |   reg window  | RV32IMC, contexts, |        |
              |               | job issue, trace   |        |
              |               +--------------------+        |
              |   bank debug    | jobs, ownership,          |
              v                 v scalar access             v
             +-------------------------------------------------+
             |  ak_mem: 16 banks, address generators, tickets, |
             |  ownership, crossbar                            |
             +-------------------------------------------------+
               | streams (16 ports)
               v
       +-------+-------+-------+-------+-------+--------+
       | CMAC0 | CMAC1 | CALU  |  VIT  |  BIT  |  DMA   |---> AXI4
       +-------+-------+-------+-------+-------+--------+

2 Instances
===========

The instances are listed below.

.. list-table:: Instances
   :header-rows: 1

   * - Instance
     - Module
     - Parameters
   * - ``u_ctl``
     - ak_ctl
     - ``UNITS_BUILT``, a local parameter of ak_top naming every unit
   * - ``u_sched``
     - ak_sched
     -
   * - ``u_cfg``
     - ak_cfg
     -
   * - ``u_mem``
     - ak_mem
     -
   * - ``u_cmac0``
     - ak_cmac
     - ``UNIT = UNIT_CMAC0``
   * - ``u_cmac1``
     - ak_cmac
     - ``UNIT = UNIT_CMAC1``
   * - ``u_calu``
     - ak_calu
     -
   * - ``u_vit``
     - ak_vit
     -
   * - ``u_bit``
     - ak_bit
     -
   * - ``u_dma``
     - ak_dma
     -
   * - ``u_dfe``
     - ak_dfe
     -

3 Connections
=============

The signals between units are listed below. A signal that carries one element
per unit, port or channel is indexed in the order of the shared package.

.. list-table:: Unit connections
   :header-rows: 1

   * - Signal
     - Type
     - From
     - To
   * - ``ctl_to_sched``, ``sched_to_ctl``
     - ``ctl2sched_t``, ``sched2ctl_t``
     - ak_ctl, ak_sched
     - ak_sched, ak_ctl
   * - ``ctl_abort``, ``fault_rec``
     - ``abort_req_t``, ``fault_rec_t [8]``
     - ak_ctl
     - ak_sched
   * - ``kill``
     - ``kill_t``
     - ak_sched
     - ak_ctl, ak_mem, every unit, ak_dfe
   * - ``kill_ack``
     - ``[7]``
     - the units in unit order (bits 0 to 5), ak_mem (bit 6)
     - ak_sched
   * - ``job_valid``, ``job``
     - ``[6]``, ``job_t``
     - ak_ctl
     - ak_mem, the unit of each bit
   * - ``job_ready``, ``unit_idle``
     - ``[6]``, ``[6]``
     - the units
     - ak_ctl, ak_mem (``job_ready`` only)
   * - ``unit_cpl_valid``, ``unit_cpl``, ``unit_cpl_ready``
     - ``[6]``, ``cpl_t [6]``, ``[6]``
     - units, ak_sched
     - ak_sched, units
   * - ``cpl_valid``, ``cpl``
     - 1, ``cpl_t``
     - ak_sched
     - ak_ctl
   * - ``own_op``
     - ``own_op_t``
     - ak_ctl
     - ak_mem
   * - ``bank_stat``
     - ``bank_stat_t [16]``
     - ak_mem
     - ak_ctl, the units, ak_dfe
   * - ``mem_ev``
     - ``ev_post_t [16]``
     - ak_mem
     - ak_sched
   * - ``strm_req``, ``strm_rsp``, ``strm_ctl``
     - ``[16]`` each
     - the units, each on its own ports in ``port_e`` order
     - ak_mem, and back
   * - ``ctl_scalar_req``, ``ctl_scalar_rsp``
     - ``scalar_req_t``, ``scalar_rsp_t``
     - ak_ctl
     - ak_mem, and back
   * - ``dbg_scalar_req``, ``dbg_scalar_rsp``
     - ``scalar_req_t``, ``scalar_rsp_t``
     - ak_cfg (APB to banks)
     - ak_mem, and back
   * - ``ctl_reg_req``, ``ctl_reg_rsp``
     - ``bus_req_t``, ``bus_rsp_t``
     - ak_ctl (register window)
     - ak_cfg, and back
   * - ``tcm_req``, ``tcm_rsp``
     - ``bus_req_t``, ``bus_rsp_t``
     - ak_cfg (APB to ITCM and DTCM)
     - ak_ctl, and back
   * - ``sched_reg_req``, ``dfe_reg_req``, ``mem_reg_req``
     - ``bus_req_t``
     - ak_cfg
     - ak_sched, ak_dfe, ak_mem, with their responses back
   * - ``time_now``, ``sched_irq``, ``sched_quiet``
     - 32, ``[6]``, 1
     - ak_sched
     - ak_cfg
   * - ``post_mask``, ``bp_cfg``
     - ``[8]``, ``bp_cfg_t``
     - ak_cfg
     - ak_sched, ak_ctl
   * - ``dfe_ev``
     - ``ev_post_t [4]``
     - ak_dfe
     - ak_sched
   * - ``rearm_valid``, ``rearm_groups``
     - 1, 32
     - ak_sched
     - ak_dfe
   * - ``dfe_overflow``
     - 1
     - ak_dfe
     - ak_cfg
   * - ``cap_wr``, ``cap_chan``, ``cap_own``
     - ``cap_wr_t [5]``, ``[5][1]``, ``cap_own_t [2]``
     - ak_dfe
     - ak_mem
   * - ``retire_trace``
     - ``retire_t``
     - ak_ctl
     - testbenches, by hierarchical reference
   * - ``cpl_trace``
     - ``cpl_trace_t``
     - ak_sched (``o_cpl_valid``, ``o_cpl``)
     - testbenches, by hierarchical reference
   * - ``abort_trace``
     - ``abort_trace_t``
     - ak_sched (``o_abort_trace``)
     - testbenches, by hierarchical reference

The top-level ports go straight to one unit each. The sample ports and gain
words belong to ak_dfe, APB4 and ``o_irq`` to ak_cfg.

4 DMA connections
=================

The AXI4 ports go straight to ak_dma. Besides its job, stream and kill
connections, ak_dma drives the signals listed below.

.. list-table:: DMA connections
   :header-rows: 1

   * - Signal
     - To
     - Use
   * - ``dma_wr_bank``
     - ak_mem ``i_dma_wr_bank``
     - Bank of the beat offered on the DMA to-bank port
   * - ``dma_abort``
     - ak_sched ``i_abort_dma``
     - Abort request of an error response, with the epoch of its transfer
   * - ``dma_idle``
     - ak_cfg ``i_dma_idle``
     - No AXI transfer outstanding (``STATUS.DMA_IDLE``)
   * - ``dma_stop``
     - ak_dma ``i_stop``, from ak_cfg
     - ``CTRL.DMA_STOP``, no new burst is started

5 Unused signals
================

The three trace signals have no load in the design. They are gathered into
the sink signal ``unused_trace``, which Verilator does not report as unused,
and synthesis removes them.

6 File list
===========

``rtl/ak_top.f`` lists the shared package and RAM wrapper first, then the
files of every unit in the order of its own file list, each file once, and
ak_top last. A unit that adds a file to its own list must add it here too.

7 Smoke test
============

``top_smoke`` in ``dv/tests/lists/top_smoke.list`` is a plain sanity check of
the connections, not a verification of the units. It writes a small program
into ITCM through APB and reads it back, starts context 0 in group 1 through
the context registers, and waits until the program has stored two words and
its ``mhartid`` in DTCM, read back through APB. It checks that the context is
RUNNING, that ``retire_trace`` carried the program's instructions and that the
AXI4 outputs stay idle. It then sets a relative deadline for group 1, captures
a counter on sample port 0 into bank 2 with a software trigger, and reads the
history and the samples after the trigger back through the APB bank window.
The program is ``dv/tests/cases/dfe/top_smoke.S``.

8 Integration tests
===================

The white-box tests of ``dv/tests/lists/top.list`` run programs on the whole
top level and check it against a NumPy model of the MAC cluster arithmetic,
against register and bank read-backs, and against invariants probed inside
the top level. The testbench and the tests are described in
``dv/unit/top/README.rst``. The figures below were measured by them.

.. list-table:: Measured at the top level
   :header-rows: 1

   * - Quantity
     - Result
     - Limit
     - Make target
   * - Yield in ID to the next context's first instruction in EX
     - 3 cycles
     - 4
     - ``make test TESTS=top_yield_latency``
   * - Yield in ID to the live crossbar connection of that context's first
       job
     - 4 cycles
     - 4
     - ``make test TESTS=top_yield_latency``
   * - Abort request to every bank, unit slot and context released
     - 14 cycles (20 groups in ``top_abort_all_groups``)
     - 64
     - ``make test TESTS='top_*'``
   * - FFT SQNR of captured blocks against double precision
     - 66.8 dB
     - 60 dB
     - ``make test TESTS='top_fft*'``
