.. ============================================================================
.. architecture.rst : Angklung-BBP block architecture
.. ============================================================================

==============================
Angklung-BBP Architecture
==============================

1 Design
========

Angklung-BBP is a programmable baseband processor that receives a
four-antenna OFDM stream and a narrowband single-carrier stream at the same
time. One controller issues long vector jobs, one per cycle, to execution
units that run concurrently on their own data banks. This is the
single-instruction-stream, multiple-task organisation of *Simultaneous
multi-standard support in programmable baseband processors* (section II.B).
Banks are handed between units by reconnecting a crossbar, never by copying.
Each unit has its own bank address generators, with the address modes of
*Energy Efficient Cluster Co-processors* (section 2). Jobs travel on
valid/ready interfaces and carry their whole configuration, in the manner of
the latency-insensitive modules of *Airblue: A Highly-Configurable FPGA-Based
Platform for Wireless Network Research* (chapter 3).

Eight hardware contexts share the controller pipeline. Each has its own
register bank, PC, loop registers and job descriptors, so a context switch
only moves a bank pointer. A scheduler picks the next context at every yield
by earliest deadline.

The block contains the units below. Unit names are also the RTL module
prefixes.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Instances
     - Role
   * - ak_ctl
     - 1
     - RV32IMC five-stage controller, 16 KB ITCM, 8 KB DTCM, eight register
       banks, two-level zero-overhead loops, vector job issue
   * - ak_sched
     - 1
     - Context states, 32-entry task-group table, events, timers, EDF pick,
       deadline watchdog, completion arbiter, abort sequencer
   * - ak_mem
     - 1
     - 16 data banks with sub-bank skew, an address generator and owner tag
       per bank, tickets, bank crossbar
   * - ak_cmac
     - 2
     - 4-way complex MAC cluster: radix-4 FFT, dot product, correlation,
       complex vector multiply, matrix-vector products
   * - ak_calu
     - 1
     - 4-way complex ALU cluster: add, subtract, squared magnitude, maximum
       search, NCO rotation, CORDIC, soft demapping
   * - ak_dfe
     - 1
     - Five sample ports, two capture channels with detector, AGC and
       noise-floor estimate
   * - ak_vit
     - 1
     - K=7 64-state soft Viterbi decoder
   * - ak_bit
     - 1
     - Deinterleaver, descrambler, CRC, bit packing
   * - ak_dma
     - 1
     - 128-bit AXI4 manager with per-context descriptor queues
   * - ak_cfg
     - 1
     - APB4 registers, interrupts, run control, per-task counters

Data flows as follows. Samples enter ak_dfe and are written into capture
banks. A context issues jobs. Each job names its unit, its banks and its
configuration, and the unit streams data from and to its banks through the
crossbar. Results that are not vectors (a dot product, a maximum and its
index, a CRC verdict, a block exponent) return in the job's completion record.

The state of the build is given in the README. Every unit is built and
connected at the top level.

2 Block diagram
===============

The following diagram shows the units and their main connections.

.. code-block:: text

      sample ports (5)                        APB4           AXI4
           |                                   |               |
      +---------+  capture writes        +-----------+    +---------+
      | ak_dfe  |----------------+       |  ak_cfg   |    | ak_dma  |
      +---------+                |       +-----------+    +---------+
           | detect              |          |  regs           | stream
           v                     v          v                 v
      +----------+  pick   +-----------------------------------------+
      | ak_sched |<------->|                 ak_mem                  |
      +----------+         |   16 banks x 4 sub-banks, generators,   |
           ^  kill         |   owner tags, tickets, crossbar         |
           |               +-----------------------------------------+
      +----------+  jobs       ^        ^        ^        ^       ^
      |  ak_ctl  |------------>| cmac0  | cmac1  | calu   | vit   | bit
      +----------+             +--------+--------+--------+-------+

3 Controller and contexts
=========================

ak_ctl is an in-order IF, ID, EX, MEM, WB pipeline. Every instruction in
flight carries its context number, and forwarding and hazard checks compare
context and register together. ITCM is built from two single-port macros
holding even and odd words, so one fetch returns 64 bits and any instruction
that starts on a halfword comes out of one read. Multiply takes EX and MEM.
Divide is an iterative unit of at most 34 cycles that writes its quotient to
the dividing context's bank through a reserved write-back slot.

Vector work is issued in two steps. Setup instructions write the context's
descriptors and parameters, and an issue instruction copies them into one job
message. Units keep no configuration of their own, so later setup cannot
change an issued job.

A yield in ID at cycle t lets the next context fetch at t+1 and issue at t+3.
The scheduler keeps a registered first and second choice, which the
controller masks with the current READY vector. A job issued by the new
context to an idle unit whose banks have no outstanding ticket takes the
fast-start path. It loads the address generators and crossbar selects from
EX directly, so the connection is live at t+4. Fast start is refused for a job
that names a unit or bank also named by an issue or ownership operation not
yet reflected in the registered flags.

An instruction that cannot finish without stalling other contexts (a full
queue, a bank pending hand-over, a busy divider, a wait with nothing pending)
is not retired. Its context leaves the controller and retries the
instruction later.

4 Scheduler and abort
=====================

The task-group table holds each group's relative deadline, period class,
priority, absolute deadline when armed, epoch and counters. The pick is the
earliest armed deadline, then the shorter period class, then the higher
priority, then the lower context number. All pairs of contexts are compared
at once and the result is registered.

An abort of a group disarms its deadline, advances its epoch, parks its
contexts and holds kill to every unit as a level. Units drop the group's jobs
and streams, ak_mem returns its banks, and finally the contexts restart in
WAITING. Requests carry the group's epoch, so a late request from before the
abort is ignored. The abort completes within 64 cycles.

5 Data memory
=============

There are 16 banks of 1,024 complex words, each of four single-port
sub-banks of 256 x 32. Word address a with base-4 digits d4..d0 is placed in
sub-bank (d0+d1+d2+d3+d4) mod 4 at row a >> 2, so four addresses that differ
in one digit fall in four different sub-banks. That covers the operands of
every radix-4 butterfly and every aligned group of four samples.

Each bank has its own address generator, so addresses never cross the
crossbar, and its own owner tag and ticket pair. Jobs and ownership
operations on one bank take effect in issue order through the tickets. The
crossbar connects 16 stream ports to 16 banks, with four read and four write
lanes per port. Capture writes and scalar accesses reach the sub-banks on
side paths without a connection.

6 Budgets
=========

Timing budgets are for the ASAP7 slow corner, where a 32-bit add stage takes
1.1 ns and a 16 x 16 multiply 1.5 ns against the 2.78 ns period. A stage
holds one multiply, or one 32 to 40-bit add with its mux, never both. The
crossbar, the sub-bank permutation and the RAM access are registered
separately. The EDF pick, the ticket comparison, the fast-start flags and the
abort fan-out are registered.

The OFDM workload per symbol is shown below against 2,304 cycles, for four
antennas, 200 data subcarriers and 64-QAM at rate 3/4 (1,200 LLRs and 900
data bits per symbol). Narrowband bursts at 2 Msps add well under 10% of any
unit.

.. list-table:: Workload per OFDM symbol
   :header-rows: 1

   * - Unit
     - Work per symbol
     - Cycles
   * - CALU
     - prefix removal and NCO rotation of 4 x 256 samples, demap of 200
       subcarriers
     - about 450
   * - CMAC0
     - two 256-point FFTs with headroom pass
     - about 780
   * - CMAC1
     - two 256-point FFTs and four-antenna combining
     - about 1,080
   * - VIT
     - 900 bits, with a traceback deep enough for the punctured rates
     - about 1,200
   * - BIT
     - deinterleave 1,200 LLRs, descramble and CRC 900 bits
     - about 450
   * - CTL
     - scalar and issue instructions
     - about 400

Memory is 64 sub-bank macros of 256 x 32, two ITCM macros and one DTCM
macro of 2,048 words. Register files, queues and tables are flip-flops.
