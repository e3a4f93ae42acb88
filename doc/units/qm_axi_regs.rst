==============================================
qm_axi_regs Memory Master and Job Control
==============================================

1 Function
==========

qm_axi_regs carries all DRAM traffic of the instance on one AXI4 master,
holds the APB registers and runs the job. It arbitrates the memory ports of
the units by traffic class, buffers every read burst it issues so that
``m_axi_rready`` never falls, and issues a write address only with the whole
burst of write data in hand. On a job start it reads the descriptor and the
state table, drives the ``ax_cfg_*`` signals, broadcasts the state entries and
starts the units. It collects errors, raises the interrupt and runs the
abort. The register map is given in interface section 12.

2 Ports
=======

2.1 Memory ports of the units
-----------------------------

Each memory port follows the convention of design section 2.3. The ports
served and their traffic classes are listed below. The class is also the
AXI ID.

=========== ============ ===== ==========================================
Port        Class        ID    Traffic
=========== ============ ===== ==========================================
internal    control      0     descriptor and state table
``lw_mc``   control      0     free ring
``ts_mf``   render fetch 1     bitmaps, tile records, list and primitive blocks
``rs_ml``   tile load    2     color samples and D24S8
``lw_mr``   bin read     3     tile record re-miss
``pw_mw``   bin write    4     primitive blocks
``lw_mw``   bin write    4     list blocks, tile records, bitmaps
``rs_ms``   tile store   5     resolved rows, samples, D24S8
=========== ============ ===== ==========================================

2.2 Other ports
---------------

The remaining ports are listed below. ``m_axi_*`` carries the standard
AXI4 channel signals named in design section 2.7, with ``m_axi_arlen`` and
``m_axi_awlen`` 8 bits wide. Cache, protection, lock and QoS signals are not
driven, so the interconnect uses its defaults.

======================= ====== ===== ==================================================
Port                    Dir    Width Description
======================= ====== ===== ==================================================
``strap_inst``          in     2     instance number, drives ``ax_cfg_inst``
``psel`` ... ``pslverr``             APB slave, interface section 12
``irq``                 out    1     interrupt, level
``ax_cfg_*``            out          job configuration, design section 2.4
``ax_st_valid``         out    1     state entry broadcast
``ax_st_index``         out    8     entry number
``ax_st_data``          out    256   entry, ``QM_STE_*``
``ax_job_start``        out    1     pulse after the last state entry
``ax_abort``            out    1     abort in progress
``ts_ax_phase``         in     3     phase controller state, shown in STATUS.PHASE
``ts_ax_done``          in     1     pulse when the job completes
``ts_ax_oom``           in     1     out of free blocks
``ts_ax_abort``         in     1     another instance shows an abort
``pi_ax_drop``          in     1     pulse when a triangle is dropped
``pi_ax_drop_cause``    in     2     cause of the drop, shown in ERR.DROP_CAUSE
``or_ax_stray``         in     1     pulse when a stray return is dropped
``bl_ax_discard_err``   in     1     pulse on an unexpected discard mask
``<unit>_idle``         in     1     one per unit, high when the unit holds no work
======================= ====== ===== ==================================================

3 Read Path
===========

3.1 Arbitration and credits
---------------------------

One request is granted per cycle, in round-robin order over the five read
requesters, into a registered AR stage. A request is eligible only when its
class has a credit, its class buffer has room for the whole burst, and the
class address queue has room. At most 64 reads are outstanding. Each class
keeps a reserved share of the credits, and the rest are shared, so no class
can take the credits of another. The shares and buffer sizes are listed
below.

============ ======== ============= =============== ====================
Class        Reserved Buffer beats  Buffer storage  Outstanding bursts
============ ======== ============= =============== ====================
control      4        16            16 x 259 RAM    16
render fetch 8        128           128 x 259 RAM   64
tile load    8        64            64 x 259 RAM    64
bin read     4        32            32 x 259 RAM    32
shared       40
============ ======== ============= =============== ====================

A credit is returned when the last beat of a burst arrives. Buffer room is
reserved at grant and freed as the unit takes each beat. A unit that takes
its data slowly therefore holds back only its own class.

3.2 Return data
---------------

``m_axi_rready`` is high in every cycle after reset. Each beat is written
into the buffer of its class, selected by ``m_axi_rid``. Beats of different
IDs may interleave. Each buffer is a RAM queue with two output entries, so a
unit can take one beat per cycle. The control class buffer serves both the
internal fetcher and ``lw_mc``, and a queue of requester numbers in grant
order steers each burst to the port that asked for it.

4 Write Path
============

Each write port has a two-entry address queue and an eight-beat data queue
in flops. A port is eligible for the AW stage when its oldest address has
all of its data beats buffered and the response queue of its class has room.
Grants are round-robin over the three ports. After the AW handshake the
port's number enters a four-entry order queue, and the W channel sends the
beats of the oldest entry back to back. W beats never precede their address,
and the next address can be issued while the previous burst's data is sent.

Write responses are always accepted. Bin writes of ``pw_mw`` and ``lw_mw``
share ID 4, so a 16-entry queue of requester and address in issue order
steers each response to its port. Tile stores use their own queue. The B
pulse to the unit comes one cycle after the AXI handshake.

5 Job Control
=============

5.1 Job sequence
----------------

The job moves through the states below.

======== ===================================================================
State    Work
======== ===================================================================
idle     waits for a write of DESC_LO
desc     reads the 384-byte descriptor as three 4-beat bursts
state    reads ``st_count`` entries of 32 bytes in bursts that stop at 128-byte boundaries
run      waits for ``ts_ax_done``
abort    waits for the units and the master to drain
======== ===================================================================

Descriptor beats are decoded as they arrive, beat n holding bytes 32 n to
32 n + 31. Each state entry is broadcast on ``ax_st_valid`` one cycle after
its beat arrives, with its index. ``ax_job_start`` pulses one cycle after
the last entry. The configuration registers change only while the
descriptor is read, so ``ax_cfg_*`` is stable for the whole job.

5.2 Errors and abort
--------------------

An abort begins on a write of CTRL.ABORT, on a SLVERR or DECERR on any R or
B beat, on ``ts_ax_oom``, or on ``ts_ax_abort`` when another instance
aborts. The state machine goes to abort, the internal
fetcher stops requesting, and ``ax_abort`` rises in the next cycle. The
abort ends when ``ax_abort`` has been high for at least four cycles, every
``<unit>_idle`` has been high for two cycles, no read is outstanding, and no
write address, write burst or response is pending. In that cycle the read
buffers and the write queues are cleared, STATUS.ABORT_DONE and
IRQ_STATUS.ABORT are set, and the job returns to idle.

Because the units report idle only when they hold no outstanding
transaction, a complete write burst still queued when the abort starts is
issued and its response collected. A partial burst left in the queues is
discarded when the abort ends.

The first error response is captured with its class, the start address of
its burst and the response code. Unit error pulses set their ERR bits and
IRQ_STATUS.ERROR but do not abort the job.

6 Storage
=========

The arrays of the unit are listed below.

===================== ========================= =====================================
Array                 Organisation              Implementation
===================== ========================= =====================================
read return buffers   16, 128, 64, 32 x 259     ``qm_ram_1r1w``
read address queues   16, 64, 64, 32 x 40       flops
control routing       16 x 1                    flops
write address queues  3 x 2 x 42                flops
write data queues     3 x 8 x 289               flops
write order           4 x 2                     flops
write responses       2 x 16 x 41               flops
configuration         about 1,500 bits          flops
===================== ========================= =====================================

7 Verification
==============

The unit test ``dv/unit/axi_regs`` connects qm_axi_regs to a C++ AXI slave
with random latency, random ready on AR, AW and W, and beats of different IDs
interleaved. Read and write client models drive all seven memory ports at
once with random burst lengths and random ready on the R channels. The test
checks every read beat against the memory image, every written byte, the
order and codes of B responses, the burst shape, at most 64 reads in flight,
RREADY during RVALID, write data following each address without a gap, and
that every client keeps being served. It runs jobs with 256 and random
state entry counts and checks every ``ax_cfg_*`` field and state entry,
refused starts while busy and during an abort, SLVERR and DECERR on reads
and writes with the captured class, address and code, software,
out-of-memory and remote aborts, unit error pulses, interrupt enable and clear,
unmapped and reserved APB offsets, and APB accesses in the first cycle after
reset. It first runs ``dv/unit/axi_regs/check_regs.py``, which compares
``sw/qm_regs.h`` with the register table of interface section 12 and fails
on any difference.

The checker ``dv/sva/qm_axi_regs_sva.sv`` asserts the AR, AW and W
handshakes, the burst shape and IDs, RREADY and BREADY, the credit and
buffer limits, PSLVERR only in an access phase, and that ``ax_abort`` falls
only after every unit and both paths were idle.
