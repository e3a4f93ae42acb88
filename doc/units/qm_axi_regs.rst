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
abort. The register map is given in the Interface Specification, section 12.

The unit is built from the modules below. ``qm_axi_regs_rd`` and
``qm_axi_regs_wr`` keep their hierarchy through synthesis, so the unit is
laid out as three blocks: these two and the logic of ``qm_axi_regs``, into
which ``qm_axi_regs_job`` and ``qm_axi_regs_cnt`` are flattened.

===================== ======================================================
Module                Role
===================== ======================================================
``qm_axi_regs``       APB decode and read data, errors, interrupt
``qm_axi_regs_job``   job states, abort, descriptor and state table fetch,
                      configuration registers, state broadcast
``qm_axi_regs_rd``    read arbitration, credits, return buffers, kept block
``qm_axi_regs_rbuf``  RAM return buffer of one class
``qm_axi_regs_wr``    write arbitration, data buffers, B routing, kept block
``qm_axi_regs_cnt``   event counters
===================== ======================================================

2 Ports
=======

2.1 Memory ports of the units
-----------------------------

Each memory port follows the convention of the Design Description, section 2.3.
The ports served and their traffic classes are listed below. The class is
also the AXI ID.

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

The remaining ports are listed below. ``m_axi_*`` carries the standard AXI4
channel signals named in the Design Description, section 2.7, with
``m_axi_arlen`` and ``m_axi_awlen`` 8 bits wide. Cache, protection, lock and
QoS signals are not driven, so the interconnect uses its defaults.

========================= ====== ===== ==================================================
Port                      Dir    Width Description
========================= ====== ===== ==================================================
``clk``, ``rst_n``        in     1     clock, reset from the synchronizer of qm_top
``strap_inst``            in     2     instance number, drives ``ax_cfg_inst``
``psel`` ... ``pslverr``               APB slave (Interface Specification, section 12)
``irq``                   out    1     interrupt, level
``ax_cfg_*``              out          job configuration (Design Description, section 2.4)
``ax_st_valid``           out    1     state entry broadcast
``ax_st_index``           out    8     entry number
``ax_st_data``            out    256   entry, ``QM_STE_*``
``ax_job_start``          out    1     pulse after the last state entry
``ax_abort``              out    1     abort in progress
``ax_abort_drain``        out    1     pulse when a job that has not started is aborted
``ax_abort_shown``        out    1     abort of a started job, for the bundle's ``abort`` field
``ax_owe``                out    4     owe bits for the bundle, zero while a job is started and not aborting
``ax_tag``                out    4     DESC_LO.TAG of the last job start, for the bundle's ``tag`` field
``ts_ax_phase``           in     3     phase controller state, shown in STATUS.PHASE
``ts_ax_done``            in     1     pulse when the job completes
``ts_ax_oom``             in     1     out of free blocks
``ts_ax_abort``           in     1     another instance shows an abort
``sb_abort``              in     4     abort field of every instance's bundle
``sb_active``             in     4     active field of every instance's bundle
``sb_owed``               in     4     owe bit of this instance in every instance's bundle
``sb_owe_any``            in     4     any owe bit set in each instance's bundle
``sb_tag``                in     16    tag field of every instance's bundle, instance 0 lowest
``pi_ax_drop``            in     1     pulse when a triangle is dropped
``pi_ax_drop_cause``      in     2     cause of the drop, shown in ERR.DROP_CAUSE
``or_ax_stray``           in     1     pulse when a stray return is dropped
``bl_ax_discard_err``     in     1     pulse on an unexpected discard mask
``<unit>_idle``           in     1     one per unit, high when the unit holds no work
``ev_*``                  in           event inputs of the counters, section 7
========================= ====== ===== ==================================================

3 Read Path
===========

3.1 Arbitration and credits
---------------------------

One request is granted per cycle, in round-robin order over the five read
requesters, into a registered AR stage. A request is eligible only when its
class has a credit, its class buffer has room for the whole burst, and the
class has fewer bursts outstanding than its address ring holds. At most 64
reads are outstanding. Each class
has a reserved share of the 64 credits. A class below its share always has a
credit while fewer than 64 reads are outstanding. A class at or above its
share has one only while the outstanding reads plus the unused shares of the
other active classes stay below 64, where a class is active while it has a
request waiting or a read outstanding (registered one cycle late). A class
alone therefore keeps up to 64 reads in flight, and a class that becomes
active gets its share back within one read latency, because no other class
takes a credit that its share needs. The shares and buffer sizes are listed
below.

============ ======== ============= =============== ====================
Class        Reserved Buffer beats  Buffer storage  Outstanding bursts
============ ======== ============= =============== ====================
control      4        16            16 x 259 RAM    16
render fetch 8        256           256 x 259 RAM   64
tile load    8        64            64 x 259 RAM    64
bin read     4        32            32 x 259 RAM    32
============ ======== ============= =============== ====================

A credit is returned when the last beat of a burst arrives. Buffer room is
reserved at grant and freed as the unit takes each beat. A unit that takes
its data slowly therefore holds back only its own class. The render-fetch
buffer holds 64 bursts of four beats, so that class alone covers 64 reads of
128 bytes, 8 KB, in flight.

The room of each class is compared with all four burst lengths from its
allocation count alone, so the length of a request only selects one of four
flags. The grant is formed one-hot, and each ``*_ar_ready`` output is its
grant bit ANDed with a free AR stage. A request length therefore reaches the
ready outputs through a multiplexer and the round-robin choice, not through
an adder.

3.2 Return data
---------------

``m_axi_rready`` is high in every cycle after reset. Each beat is written
into the buffer of its class, selected by ``m_axi_rid``. Beats of different
IDs may interleave. Each buffer is a RAM queue with two output entries, so a
unit can take one beat per cycle. The control class buffer serves both the
internal fetcher and ``lw_mc``, and a queue of requester numbers in grant
order steers each burst to the port that asked for it.

3.3 Reads after the issue stop
------------------------------

From the first cycle of an abort until the next job start, the issue stop
of section 5.2 holds the AR stage. An address already in it stays valid until
its handshake. A request that a unit still presents is then granted as usual
but answered inside the unit, one burst at a time and only once every read
of the port has returned, so its beats queue behind the real ones of its
class. The beats carry zero data, OKAY and ``rlast`` on the last one, and
they give way to any beat on the R channel. Credits, buffer room and the
address ring are kept as for a port read.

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

The issue stop of section 5.2 also holds the AW stage. Once the address
waiting there has had its handshake and every issued burst has sent its
data, the bursts still queued are dropped. Each port discards one beat per
cycle, and the last beat of a burst pops its address and sends the unit a B
pulse with OKAY one cycle later. A dropped burst waits in any cycle with
``m_axi_bvalid`` high, because a unit takes one response per cycle. A
burst whose data is still incomplete waits for its beats, and one left
incomplete at the end of the abort is cleared with the queues.

5 Job Control
=============

5.1 Job sequence
----------------

The job moves through the states below.

======== ===================================================================
State    Work
======== ===================================================================
idle     waits for a write of DESC_LO with an instance count of 1, 2 or 4
desc     reads the 384-byte descriptor as three 4-beat bursts
state    reads ``st_count`` entries of 32 bytes in bursts that stop at 128-byte boundaries
run      waits for ``ts_ax_done``
abort    waits for the units and the master to drain
======== ===================================================================

Descriptor beats are decoded as they arrive, beat n holding bytes 32 n to
32 n + 31. Each state entry is broadcast on ``ax_st_valid`` one cycle after
its beat arrives, with its index. ``ax_job_start`` pulses one cycle after
the last entry. ``ax_cfg_insts`` is taken from DESC_LO at the start, and the
other configuration registers change only while the descriptor is read, so
``ax_cfg_*`` is stable for the whole job. A descriptor whose instance count
differs from DESC_LO sets ERR.REFUSED and aborts the job two cycles after its
first beat.

The region beats (beat 4 + 2 i for instance i) are checked for every
instance below ``ax_cfg_insts``. A descriptor in which such an instance has
``ring_size`` below ``list_wm`` or ``prim_blocks`` below ``prim_wm`` sets
ERR.RESERVE and aborts the job two cycles after its last beat, before any
state entry is requested. The result of each compare is registered on its
beat, so the refusal itself is made from flops. Every instance reads all of
the regions, so each instance that receives the whole descriptor before an
abort from another instance reaches it sets ERR.RESERVE itself. The bit is
also set when a remote abort arrives in the same or the next cycle.

5.2 Errors and abort
--------------------

An abort begins on a write of CTRL.ABORT, on a SLVERR or DECERR on any R or
B beat, on ``ts_ax_oom``, or on ``ts_ax_abort`` when another instance
aborts. The state machine goes to abort, the internal fetcher stops
requesting, and ``ax_abort`` rises in the next cycle.

A separate issue stop flop rises with ``ax_abort`` and falls only at the
next job start. It blocks every grant to the AR and AW stages (sections 3.3
and 4), and it is registered apart from ``ax_abort`` so that its loads stay
off the abort flag's long paths. A second flop, the quiet flag, rises in the
cycle after the issue stop once neither AXI address channel holds an address
that waits for its handshake. ``ax_abort_shown`` and the settle count of the
abort both wait for the quiet flag, so the bundle shows ``abort`` only when
no AR or AW handshake can follow. The quiet flag, like the issue stop, holds
until the next job start.

The abort ends when the quiet flag has been high for at least four cycles,
every ``<unit>_idle`` has been high for two cycles, no read is outstanding,
and no write address, write burst or response is pending. In that cycle the read
buffers and the write queues are cleared, STATUS.ABORT_DONE and
IRQ_STATUS.ABORT are set, and the job returns to idle. No read is granted in
a cycle in which the abort may end, that is once the settle count is full
while every ``<unit>_idle`` was high in the cycle before, so that no input
reaches the ``*_ar_ready`` outputs through the end of the abort.

The cycles of an abort of a started job are listed below, with X the first
cycle of ``ax_abort`` and Q the first cycle of the quiet flag. Q is X + 1
unless an address waits for its handshake in cycle X or later.

================ ======================================================
Cycle            Event
================ ======================================================
X - 1            abort requested
X                ``ax_abort`` and issue stop high, no grant to AR or AW
X + 1            bundle drops ``active``
Q                quiet flag and ``ax_abort_shown`` high
Q + 1            bundle shows ``abort`` (cycle A of the Interface Specification, section 11.3)
Q + 3 or later   abort ends, STATUS.ABORT_DONE set in the next cycle
================ ======================================================

qm_tile_sched reports the aborts of other instances only while its job
runs. From the write of DESC_LO until then, the unit watches ``sb_abort`` and
``sb_owed`` itself. The bits are gathered in a register. ``ax_abort`` rises
three cycles after ``sb_abort`` shows another active instance, and four
cycles after the second of two consecutive cycles in which ``sb_owed`` shows
one under the tag of the job (section 5.3). When an
abort begins in the desc or state state,
``ax_abort_drain`` pulses in the first cycle of ``ax_abort``. qm_prim_in then
opens its port and drops the frame up to its TLAST, because the port is
otherwise opened only by ``ax_job_start``.

``ax_abort_shown`` is high from the quiet flag of an abort that begins in
the desc, state or run state until the abort ends. An abort in the idle
state is not shown, so it leaves the other instances alone.

The owe bits of the Interface Specification, section 9.5, are a 4-bit
register. The write of DESC_LO that starts a job sets it to the active
instances other than this one and loads DESC_LO.TAG into a 4-bit tag register.
Every cycle, the bit of each instance whose bundle shows ``active``,
``abort``, or the owe bit of this instance with a tag equal to its own is
cleared. The whole register is cleared instead when another instance shows
``active`` or ``abort`` with a different tag. The owe bit and the different
tag count only in two consecutive samples (section 5.3). ``ax_owe`` shows the
register in the idle and abort states, and qm_ts_phase puts it and ``ax_tag``
on the bundle one cycle later, in step with ``abort``. The same tag comparison
masks ``sb_owed`` while a job is started, so an owe bit left by a job that
software gave up does not abort the start.

A write of DESC_LO that would otherwise start a job is refused when its tag T
is stale, that is when another instance shows any owe bit with tag T
(``sb_owe_any``), or when the owe register is nonzero and the tag register
holds T. Any owe bit refuses the start, not only one for this instance, so
that every instance of such a job is refused and none waits for another. The
check compares ``pwdata[6:3]`` with the older entry register of the four
``sb_tag`` fields and with the tag register in the cycle of the write. A
refused start sets ERR.TAG (bit 10) and IRQ_STATUS.ERROR and changes no other
register, so the job stays idle and ``ax_owe``, ``ax_tag`` and
``ax_abort_shown`` keep their values. ERR.REFUSED is set only for a start
refused while busy or with a bad instance count.

The first error response is captured with its class, the start address of
its burst and the response code. Unit error pulses set their ERR bits and
IRQ_STATUS.ERROR but do not abort the job.

The start addresses of the read bursts are kept in issue order in one ring
per class, held in a 176 x 40 RAM. An address is written in the cycle after
its grant, before the first beat of its burst can arrive, and the ring head
of the beat's class is read only for a beat with an error response. The
address is then available one cycle after that beat, together with the class
and the response code.

5.3 Sideband reads
------------------

The ``sb_active``, ``sb_abort``, ``sb_owed``, ``sb_owe_any`` and ``sb_tag``
inputs are registered on entry and again one cycle later, in 64 flops. A
bundle sampled in the cycle in which its instance is reset can hold any mix
of its old values and zero, and the next sample is zero (Interface
Specification, section 11.2). A clearing flop only falls, so a flag that
reads 1 in that sample was set, while the tag beside it can be partly
cleared. Every decision on a remote tag therefore needs its flag in both
entry registers and takes the tag from the older one. A decision on a flag
alone acts on the input of one cycle. The decisions are listed below.

========================================= ============================== ==================================
Decision                                  Inputs                         Sample
========================================= ============================== ==================================
start aborted by an abort                 ``sb_abort``                   input
start aborted by an owe bit               ``sb_owed``, ``sb_tag``        both registers after the start,
                                                                         older tag
noted instance cleared, active or abort   ``sb_active``, ``sb_abort``    input
noted instance cleared, owe bit           ``sb_owed``, ``sb_tag``        both registers after the start,
                                                                         older tag
every note dropped for a later job        ``sb_active``, ``sb_abort``,   flag in both registers after the
                                          ``sb_tag``                     start, older tag
start refused for another instance's owe  ``sb_owe_any``, ``sb_tag``     both registers, older tag
========================================= ============================== ==================================

The mixed sample can therefore take part in no decision on a tag. In the
cycle after it, a decision rests on the older register, which holds the whole
bundle of the cycle before the reset. On a flag alone the mixed sample can
only take or miss the decision of its cycle, and the instance that is reset
has set that flag in either case. The registers sit at the inputs, so the
refusal compares ``pwdata[6:3]`` with a flop in place of an input port and
no path through the job logic gets longer.

The decisions against the tag register count only bundles sampled after the
write of DESC_LO that loaded it. In the cycle of that write another instance
can still show ``abort`` under the tag of its previous job, one cycle after
its STATUS.BUSY has fallen, and in the cycle after the write both entry
registers hold bundles sampled before the start. Two flops mark the entry
registers that hold bundles of later cycles, as listed below, and the
decisions on both registers wait for ``after_start_s2``. The first such decision is therefore taken in the third
cycle after the write, on the bundles of the first and second. The refusal
is made for the tag of the write itself and is not masked.

====================== ============================================ ===================================
Flop                   Value                                        Low in cycles after the write
====================== ============================================ ===================================
``after_start_s1``     the newer entry register holds a bundle of   1
                       a cycle after the last start
``after_start_s2``     both entry registers hold such bundles       1 and 2
====================== ============================================ ===================================

The decisions on the input of one cycle need no mark. In the cycle of the
write the start loads the noted instances, and the abort of a start is
gathered only from the next cycle on, so the first input that either uses
is the bundle of the cycle after the write. Both flops are low after reset,
while the entry registers hold zero.

6 Storage
=========

The arrays of the unit are listed below.

===================== ========================= =====================================
Array                 Organisation              Implementation
===================== ========================= =====================================
read return buffers   16, 256, 64, 32 x 259     ``qm_ram_1r1w``
read address rings    176 x 40                  ``qm_ram_1r1w``
control routing       16 x 1                    ``qm_fifo_clr``, flops
write address queues  3 x 2 x 42                ``qm_fifo_clr``, flops
write data queues     3 x 8 x 289               ``qm_fifo_clr``, flops
write order           4 x 2                     ``qm_fifo_clr``, flops
write responses       2 x 16 x 41               ``qm_fifo_clr``, flops
configuration         about 1,500 bits          flops
event counters        25 x 32                   flops
===================== ========================= =====================================

7 Event Counters
================

7.1 Pipeline
------------

The unit holds the 25 counters of the Interface Specification, section 12.6, in
``qm_axi_regs_cnt``. The event inputs and the AXI handshakes are registered
in the first stage, the number of events of each counter in the cycle is
formed in the second, and the third adds it to the counter. An event in cycle
t is therefore in the counter read by an APB access in cycle t + 3. The write
of DESC_LO that starts a job zeroes the counters and the increments of the
second stage, so an event is counted exactly when it occurs in the cycle of
that write or later. A counter of events that can occur several times per
cycle adds its count of set bits. No event input is ever dropped.

7.2 Event definitions
---------------------

Each counter counts the qm_top signal below, once per cycle in which the
expression is true, or once per set bit where it is a vector. A handshake
``x`` means ``x_valid && x_ready``. The nets named ``ev_*`` are formed in
qm_top from the signals given, and every other name is a qm_top net.

=================== ================================================================================
Counter             Event in qm_top
=================== ================================================================================
CNT_TRIANGLES       ``s_tri_tvalid && s_tri_tready && !s_tri_tuser``
CNT_CULL_ZERO       ``pi_ax_cull_zero``
CNT_CULL_FACE       ``pi_ax_cull_face``
CNT_CULL_GUARD      ``pi_ax_cull_guard``
CNT_CULL_SCISSOR    ``pi_ax_cull_scissor``
CNT_TILE_REFS       set bits of ``bw_lw_data[20:17]`` (``QM_BW_MASK``) at a ``bw_lw`` handshake of kind ``QM_KIND_TRI``
CNT_LIST_BLOCKS     set bits of ``lw_ax_block[3:0]``
CNT_PRIM_BLOCKS     ``pw_ax_block``
CNT_PARTIALS        ``ts_bin_release``
CNT_TILES           ``ts_rs`` handshake
CNT_TILES_CLEARED   ``ts_rs`` handshake and not both loads (below)
CNT_TILES_LOADED    ``ts_rs`` handshake and either load
CNT_TILES_STORED    ``ts_rs`` handshake and a store (below)
CNT_QUADS           ``m_quad_tvalid && m_quad_tready``
CNT_HIZ_REJECTS     set bits of ``ra_hiz_rejected[15:0]``
CNT_EARLY_KILLS     set bits of ``zs_ax_early_kill[3:0]``
CNT_LATE_KILLS      ``ev_late_kill`` (below)
CNT_WAIT_SHADER     ``m_quad_tvalid && !m_quad_tready``
CNT_WAIT_TAG        ``or_ax_tag_wait``
CNT_WAIT_SLOT       ``or_ax_slot_wait``
CNT_WAIT_WINDOW     ``pi_ax_win_wait``
CNT_READ_BEATS      ``m_axi_rvalid && m_axi_rready``
CNT_WRITE_BEATS     ``m_axi_wvalid && m_axi_wready``
CNT_BIN_CYCLES      ``ts_ax_phase`` is 1 or 2 (binning, bin barrier)
CNT_RENDER_CYCLES   ``ts_ax_phase`` is 3 or 4 (render, render barrier)
=================== ================================================================================

A tile command loads depth when its flag ``QM_TF_ZS_LOAD`` or descriptor flag
bit 1 is set, and loads color when ``QM_TF_COLOR_LOAD`` or descriptor flag bit
0 is set, where the descriptor flags are ``ax_cfg_flags``. It stores when
descriptor flag bit 2 is set and ``QM_TF_PARTIAL`` is clear, or when
``QM_TF_STORE_SAMP``, flag bit 3 or flag bit 4 is set. These are the rules of
qm_resolve, so a tile is counted when its command is taken, before the work
is done. An aborted job can therefore count tiles that are never stored.

``ev_late_kill`` is high when ``zs_bl_late_valid`` is high,
``zs_bl_late_pass`` is zero, and the ``or_rt`` handshake exactly
``QM_LATE_LAT`` (3) cycles earlier retired a quad of kind ``QM_KIND_TRI``
with ``QM_RT_LATE`` set and at least one bit of ``QM_RT_MASK`` whose pixel
is not set in ``QM_RT_DISCARD``. A late quad whose pixels the shader
discarded is therefore not counted. The handshake is
``or_rt_valid && zs_rt_ready && bl_rt_ready``.

The event outputs of the other units are registered in those units and are
defined in the table below.

======================= ================================================================================
Signal                  High in the cycle after
======================= ================================================================================
``pi_ax_cull_zero``     stage 7 of qm_prim_in culled a triangle whose doubled area is zero
``pi_ax_cull_face``     it culled a triangle of nonzero area for its facing
``pi_ax_cull_guard``    it culled a triangle whose vertex box in pixels lies outside [0, width - 1] x [0, height - 1]
``pi_ax_cull_scissor``  it culled a triangle whose box is empty only after the scissor clamp
``pi_ax_win_wait``      a triangle at the head of qm_prim_in would be taken but for ``ts_pi_limit``
``pw_ax_block``         qm_prim_wr opened a new primitive block
``lw_ax_block[b]``      the allocator of qm_list_wr granted a block to bank b
``zs_ax_early_kill[q]`` quad q of a stamp was tested early in qm_zs and no sample passed
``or_ax_tag_wait``      a quad at the qm_order input found no free tag
``or_ax_slot_wait``     a returned quad waited in qm_order for a color slot
======================= ================================================================================

A culled triangle has exactly one reason, taken in the order zero area,
facing, guard band and scissor. ``pi_ax_win_wait`` is low while a freeze or a
cut is in force, because the window is not the cause then. ``ra_hiz_rejected``
is the block vector of qm_raster, one bit per rejected 8x8 block in the
cycle of the rejection.

8 Verification
==============

The unit test ``dv/unit/axi_regs`` connects qm_axi_regs to a C++ AXI slave
with random latency, random ready on AR, AW and W, and beats of different IDs
interleaved. Read and write client models drive all seven memory ports at once
with random burst lengths and random ready on the R channels. The test checks
every read beat against the memory image, every written byte, the order and
codes of B responses, the burst shape, at most 64 reads in flight, RREADY
during RVALID, write data following each address without a gap, and that every
client keeps being served. It runs jobs with 256 and random state entry counts
and checks every ``ax_cfg_*`` field and state entry, refused starts while busy
and during an abort, SLVERR and DECERR on reads and writes with the captured
class, address and code, software, out-of-memory and remote aborts, an owe bit
after the job start and the owe bits left after that abort, an owe bit under
another tag that neither aborts a start nor counts as taking part, the owe
bits dropped when another instance shows active under a different tag, a
start written in the last cycle in which another member shows its abort of
the previous job under another tag and in the two cycles after it, each
aborted before any member takes part (every member stays owed under the new
tag, and a start under that tag is refused), the
mixed bundle of an instance that is reset (``active`` or an owe bit under a
partly cleared tag for one cycle, then zero) while this instance holds noted
instances, in each of the cycles from two before to one after a write of
DESC_LO, and while a start fetches, none of which drops a note, refuses the
start or aborts it, DESC_LO.TAG read back, an abort shown by another instance
from three cycles before ``ts_ax_done`` to two cycles after it (the job aborts
when the abort is seen before ``ts_ax_done`` and completes with no abort of
its own otherwise), an abort without a job kept off the sideband, an instance
count that is refused or differs from the descriptor, a ring and a
primitive region below their watermarks on an active instance (refused with
ERR.RESERVE, no state entry read) and a short region past the instance count
(taken), unit error pulses,
interrupt enable and clear, an abort with write bursts queued behind B
responses of 300 cycles and reads presented (no AR or AW handshake from the
cycle the bundle would show the abort, every burst taken from a unit answered
once, queued bursts and reads answered inside the unit, no AXI valid from
abort done on while the units keep requesting), and starts under a stale tag
(refused with ERR.TAG and IRQ_STATUS.ERROR, with no busy, abort, read or owe
change, for the instance's own owe bits and for another instance's owe bit
under the tag, while the next tag and the same tag after an abort that every
member joined are taken), unmapped APB offsets and those past the last
counter, and APB accesses in the first cycle after reset. It clears the
counters with a job start, checks the descriptor and state table beats in
CNT_READ_BEATS, drives every event input at random for 4,000 cycles and
compares each counter with a model (``dv/bin/run_unit axi_regs``). The wrap at
2^32 is not reached by the test. It first runs
``dv/unit/axi_regs/check_regs.py``, which compares ``sw/qm_regs.h`` with the
register tables of the Interface Specification, section 12, and fails on any
difference.

The same test measures the read bandwidth with a fixed DRAM latency of 200
cycles, AR and R always ready, and back-to-back 128-byte reads. The results
of ``dv/bin/run_unit axi_regs`` (the unit test of ``make test``) on commit
c58168c, the same on seeds 1 to 3, are listed below.

=================================== ======================= ===================
Traffic                             Bytes per clock         Reads in flight
=================================== ======================= ===================
render fetch alone                  32.0                    64 at most
render fetch and tile load together 22.5 and 9.5            64 at most
=================================== ======================= ===================

The tile load class is held to 9.5 bytes per clock by its own 64-beat buffer,
not by the credits.

The checker ``dv/sva/qm_axi_regs_sva.sv`` asserts the AR, AW and W
handshakes, the burst shape and IDs, RREADY and BREADY, the credit and
buffer limits, the credit total against the class counts, PSLVERR only in an
access phase, that ``ax_abort`` falls only after every unit and both
paths were idle, ``ax_abort_shown`` only during ``ax_abort``, no owe bit for
the instance itself, an abort within three cycles of an owe bit seen
under the job's tag while a job is started, an owe bit, a later job or an
owe bit of a stale tag taken only with its flag at the ports in the two
cycles before, no owe bit or later job taken in the two cycles after a
start, no AR or AW valid while the quiet flag is high, no AXI valid while STATUS.ABORT_DONE is set, and a
start refused for its tag leaving the job idle with no abort. At the top
level, ``dv/sva/qm_top_sva.sv`` asserts that no AR or AW handshake takes
place from the first cycle in which ``sb_out`` shows ``abort`` to the write
of DESC_LO that starts the next job. Every ``qm_fifo_clr`` carries the generic checker
``dv/sva/qm_fifo_clr_sva.sv``. The write queues of this unit take pushes by
a valid and ready handshake with the units, so a push can be offered while a
queue is full, and the queues of this unit are not bound to
``dv/sva/qm_fifo_push_sva.sv``.

At the top level, the regs test writes CTRL.ABORT to instance 1 of a
two-instance job before its start and then starts it (Interface
Specification, section 9.5 rule 1). The abort ends alone and is not shown on
the sideband, and both instances end in job done. It passes on seeds 1 and 2
on the RTL of commit c051410, as do abort_stop, abort_late, abort_start with
two instances (at ``when=fetch`` and ``when=shown``) and abort_full with two
instances on seed 1 (Verification Plan, section 5.5). On the RTL of commit
a2c04b5 the same runs pass on seed 1, with the late starts of abort_late,
abort_stop and abort_start at ``when=shown`` refused with ERR.TAG.

On the RTL of commit a2c04b5, abort_stale at ``at=load`` with one instance
and a fixed B delay of 300 cycles (``+bdelay=300``) has 15 writes
outstanding at the abort. It takes no AR or AW after the abort is shown and
reaches abort done 250 cycles after the write of CTRL.ABORT. The same run on
the RTL of 2dfac8a took three AW after the abort was shown. Five more such
runs with B delays of 300 and 400 cycles on one, two and four instances
pass with no AR or AW after the abort is shown.
