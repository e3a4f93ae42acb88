==========================================
qm_order Dispatch and Ordered Retire
==========================================

1 Function
==========

qm_order gives every quad from qm_zs one of 256 tags, sends it to the shader
on the quad dispatch stream and takes the shaded quad back on the return
stream in any order. It retires each returned quad to qm_zs and qm_blend on
the ``or_rt`` stream as soon as no quad dispatched earlier at the same
context and quad position is still pending. Quads at other positions retire
as they return. A quad also needs a color slot bound to its context, and the
tile end token of a context is retired only after every quad of that tile.

The unit is built from the modules below. ``qm_order_alloc``,
``qm_order_chain`` and ``qm_order_retire`` keep their hierarchy through
synthesis, so the unit is laid out as four blocks: these three and the logic
of ``qm_order`` itself.

=================== ==========================================================
Module              Role
=================== ==========================================================
``qm_order``        input, link stage, return capture, contexts, dispatch queue
``qm_order_alloc``  tag counter, release delay and retired-tag ring, kept block
``qm_order_chain``  chain tails and per-tag chain state, kept block
``qm_order_retire`` ready tags, retire choice, cooling and late lines, retire
                    stage and the attribute and payload RAMs, kept block
``qm_order_pick``   round-robin search of the ready tags, flattened into
                    ``qm_order_retire``
=================== ==========================================================

``qm_order_chain`` is read at the registered return tag and the registered
pick, and ``qm_order_retire`` chooses between the two reads. The chain table
receives only the choice (``take_fresh`` and ``sel_quad``) and applies it to
its own two reads, so the successor and chain of the selected quad do not
pass through the other block and back. The chain table addresses its reads
with its own copies of the pick, loaded in the same cycles as the pick in
``qm_order_retire``, and of the return tag, so no read multiplexer is driven
from the other block and the return tag of ``qm_order`` drives only the
arrays of the other blocks. The chain of the link stage is compared with the
chains of both candidates before the choice, so the choice, which arrives
late in the cycle from the other block, only selects the result. In the same
way ``qm_order`` receives the tile-end choice (``take_end``) and combines it
with its own copy of the retire stage advance, so ``ax_abort`` and the retire
ready inputs reach the pending tile ends without crossing a block boundary.
Besides the copies, the split adds two registers for the slot-wait flag.
The ready contexts (``ctx_ready``) are registered in ``qm_order_retire``,
so the merge of the 256 ready tags ends at a flop in the block that computes
it. ``qm_order`` registers its slot bits in the same cycle and combines the
two, and the flag is that of the unit as a whole delayed by one cycle
(section 3.5). Every other cycle timing of section 3 is that of the unit as
a whole.

The fresh-return test of section 3.3 reads the head bit, context, in-flight
bit and cooling state of the returned tag. These are read one cycle early,
at the tag of the return beat, with the writes of that cycle forwarded, and
are registered with the tag. The retire choice therefore starts at flops in
``qm_order_chain``, ``qm_order`` and ``qm_order_retire`` instead of at
256-way read multiplexers. The registered bits always equal the arrays read
at the registered return tag, so the early read cannot be seen at the ports.

2 Ports
=======

The ports are listed below. Stream formats are the ``QM_ZQ_*``, ``QM_QD_*``,
``QM_QR_*`` and ``QM_RT_*`` fields of ``qm_defs.vh``.

====================== ====== ===== ================================================
Port                   Dir    Width Description
====================== ====== ===== ================================================
``clk``                in     1     clock
``rst_n``              in     1     asynchronous reset, active low
``zs_or_valid``        in     1     quad or token from qm_zs
``zs_or_ready``        out    1     accepted
``zs_or_data``         in     95    ``QM_ZQ_*``
``or_zs_tag``          out    8     tag given to the quad of the current handshake
``m_quad_tvalid``      out    1     dispatch to the shader
``m_quad_tready``      in     1     dispatch ready
``m_quad_tdata``       out    96    ``QM_QD_*``
``s_ret_tvalid``       in     1     return from the shader
``s_ret_tready``       out    1     high in every cycle after reset
``s_ret_tdata``        in     384   ``QM_QR_*``
``or_rt_valid``        out    1     retired quad or tile end
``zs_rt_ready``        in     1     qm_zs ready
``bl_rt_ready``        in     1     qm_blend ready
``or_rt_data``         out    412   ``QM_RT_*``
``zs_bl_late_valid``   in     1     late result of qm_zs, ``QM_LATE_LAT`` cycles after a retire
``zs_bl_late_pass``    in     16    samples that pass the late test
``bl_or_replay``       in     1     qm_blend waits for a free retire cycle to replay a parked quad
``rs_or_bind_valid``   in     1     a color slot is bound to a context
``rs_or_bind_ctx``     in     2     context of the binding
``rs_or_bind_cslot``   in     1     color slot of the binding
``ax_abort``           in     1     job abort
``or_idle``            out    1     no quad held and none at the shader
``or_ax_stray``        out    1     pulse when a return beat is dropped
``or_ax_slot_wait``    out    1     high in each cycle a returned quad waits for a color slot
``or_ax_tag_wait``     out    1     high in the cycle after a quad at the input finds no free tag
====================== ====== ===== ================================================

The retire handshake takes place when ``or_rt_valid``, ``zs_rt_ready`` and
``bl_rt_ready`` are all high.

3 Operation
===========

3.1 Tags and dispatch
---------------------

After reset, tags are handed out from a counter in the order 0 to 255. Once
each tag has been used, tags come from a ring of retired tags. A retired tag
enters the ring four cycles after its retire handshake, so qm_zs has read the
late-test depths it keeps under that tag (``QM_LATE_LAT`` is 3) before the
tag can name a new quad. ``zs_or_ready`` is low for a quad while no tag is
free, while the dispatch queue has no room and during the wait hold of
section 3.6. Tokens are accepted in every cycle and never wait for a tag.

An accepted quad moves through one link stage and a four-entry dispatch
queue, which drives ``m_quad_tdata`` directly. The link stage reads the tail
of the quad's chain, so a quad is dispatched two cycles after it is accepted
when the shader is ready. Tile tokens take no queue entry, and dispatch runs
across tile boundaries without a gap.

3.2 Position chains
-------------------

Each of the 1,024 chains (four contexts of 256 quad positions) holds the
pending quads of one position in dispatch order. The tail tag of each chain
is kept in a 1,024 x 8 RAM with a valid bit per chain in flops. Each tag has
a successor pointer and a head bit. The operations below take one cycle
each, whatever the chain length.

============ ===================================================================
Operation    Action
============ ===================================================================
link         the new quad becomes the successor of the chain's tail, or the head of an empty chain, and the new tail
retire       the successor of the retiring quad becomes head, or the chain becomes empty when the quad has none
============ ===================================================================

The tail RAM returns the old word when it is read in the cycle of a write,
so the link stage forwards the tail written in the previous cycle. A link to
a tail that retires in the same cycle makes the new quad the head of an
empty chain instead.

3.3 Return and retire
---------------------

A return beat is registered and its payload (color, depth and discard,
bits 355:0) is written into a 256 x 356 RAM at its tag. A returned quad is
ready to retire when it is the head of its chain, and it can retire once its
context holds a color slot.

A quad that returns at the head of its chain while its context holds a slot,
and that is not cooling (section 3.4), is a fresh return. It is offered to
the retire stage in the cycle after the return handshake and bypasses the
payload RAM. Every other returned quad is queued. A queued quad is marked as
returned in a bit per tag, and it is ready while it is the head of its chain
and not cooling. Among the ready tags of contexts that hold a slot, a
round-robin pick is made one cycle ahead and registered. The pick starts
after the tag picked last, skips the tag taken in the same cycle and is held
until it is taken.

The retire stage selects one quad or tile end per cycle by the rules below,
in order of precedence. Tile ends and the pick form the queued work.

============================================== ==================
Condition                                      Selected
============================================== ==================
``or_rt`` held by backpressure, or abort       nothing
fresh return                                   the fresh return
tile end ready, and no pick or the pick last   the tile end
pick                                           the pick
============================================== ==================

A fresh return never loses the port to queued work, and queued work takes
every cycle without a fresh return, except while ``bl_or_replay`` is high.
qm_blend replays a parked quad only in a cycle without a retire beat for its
s1 (qm_blend Unit Description, section 5), so queued work then leaves such a
cycle free. The request is registered before it reaches the choice, and fresh
returns do not give way to it. The selected quad's attributes are read from a
256 x 26 RAM written at accept time. The retire beat is registered, so a
fresh return retires two cycles after its return handshake when ``or_rt`` is
ready. With the 10 stages of qm_blend, its color-slot write follows 12 cycles
after the return handshake. A fresh return that arrives while ``or_rt`` is
held is queued.

3.4 Blend window
----------------

qm_blend reads the destination of a quad in its s1 and writes it in s10. A
quad that reaches s1 while an older quad at the same slot and position is in
s1 to s9 is parked in the qm_blend interlock buffer, and its replay later
takes a cycle of the retire port. qm_order keeps promoted quads out of that
window. When a selected quad has a successor, the successor becomes head. It
is marked as cooling, and its tag enters a nine-stage line, unless the
selected quad has nothing to write. The line moves in each cycle in which
the retire stage advances. The mark is set as the tag leaves the first stage,
a tag in the first stage counts as cooling, and the mark is cleared as the
tag leaves the line. The per-tag mark is thus written from a register and not
from the retire choice, which settles late in the cycle. A cooling quad is
neither fresh nor ready. The successor is therefore selected in the tenth
advance after its predecessor at the earliest, and its retire handshake
follows that of the predecessor by at least 10 cycles, also under
backpressure.

A quad has nothing to write when the shader discarded every pixel that its
sample mask covers. qm_blend does not park a quad behind such a quad
(qm_blend Unit Description, section 5), so its successor can retire in the
next cycle. A pixel coverage bit per pixel (any of its four samples in the
mask) is kept per tag from accept. It is read at the tag of the return beat
as the beat arrives and combined with the beat's discard bits, and the result
is registered with the return, so a fresh return has it in the cycle of its
selection. It is also kept per tag for the pick. The registered return tag,
which already drives the chain heads, therefore gets no further load.

A quad whose every sample fails the late test in qm_zs also writes nothing.
qm_zs sends its pass mask on ``zs_bl_late_pass`` three cycles
(``QM_LATE_LAT``) after the retire handshake, which is later than a successor
that returns just after the handshake must be selected to be written within
the 12 cycles of the Interface Specification, section 3.3. The successor of a
quad with ``QM_RT_LATE`` set is therefore not marked as its tag leaves the
first cooling stage. Its tag runs instead down a four-stage line that moves
in every cycle from the handshake. The stages are listed below.

===== ==================================================================
Stage Successor
===== ==================================================================
1, 2  kept from the pick by a bit per tag, may retire as a fresh return
3     the same, and the pass mask is compared with the covered samples of
      the quad that were not discarded
4     if a sample passed and the successor has not been selected, it is
      marked as cooling and a fresh return of it is refused in this cycle,
      otherwise its entry is dropped from the cooling line
===== ==================================================================

A marked successor cools until its entry leaves the cooling line, as for
any quad that writes. The refusal in stage 4 comes from a flag registered
with the return tag one cycle earlier, and the pick is held off by a
register per tag, so neither the return tag nor the ready tags drive more
logic. A successor that returns within two cycles of the handshake is
selected before the result is known. When the quad writes after all,
qm_blend takes the successor into its interlock buffer and replays it
behind the write (qm_blend Unit Description, section 5).

A quad that links to an empty chain is not marked, even when the quad
before it at its position was selected a few cycles earlier. It can meet the
interlock only if the shader returns it within about eight cycles of its
dispatch, and qm_blend parks it then.

3.5 Color slots and tile ends
-----------------------------

A binding from qm_resolve marks its context as holding the color slot, and
the slot number is sent with each retired beat of that context. Returned
quads of a context without a slot wait. ``or_ax_slot_wait`` is high two
cycles after each cycle in which such a quad is ready (section 3.3) and its
context holds no slot. A wait includes the cycle in which the binding of its
context arrives. A wait in the last cycle before a reset is not shown,
because the reset clears the flag.

A tile end token marks its context as ending. The tile end is retired once
the context has a slot and its count of accepted but unselected quads is
zero. Its beat carries the context, the slot and the tile flags taken from
the tile start. The binding of the context ends with the tile end retire
handshake. Retired quads carry the same tile flags.

Tile ends are retired in the order in which they became ready, which is the
order in which the last quads of their tiles were selected. Tile ends that
became ready in the same cycle are retired in tile order. The order is kept
in a matrix of one bit per pair of contexts. A context is placed behind
every other at its tile start, and a ready tile end is placed ahead of every
tile end that is not yet ready. Several tile ends can be ready at once while
fresh returns or the pick hold the retire stage, and the tile whose last
quad retired first then still leaves first. qm_resolve stores the tiles in
the order of their tile-end retires.

3.6 Progress of queued quads
----------------------------

No queued quad waits forever. Queued work is selected in every cycle in
which the retire stage advances without a fresh return, unless qm_blend asks
for the cycle to replay a parked quad, once for each parked quad. A wait
counter holds the number of fresh returns selected while queued work or a
replay waited, and it is cleared when queued work is selected or a cycle is
left free for the replay. When it reaches 15, ``zs_or_ready`` is held low for
quads until neither is left. Each accepted quad
returns once, and at most 256 quads hold a tag, so at most 256 further fresh
returns can pass the queued work, which then takes the free cycles. Tile tokens are still accepted during the hold. A tile end and the
pick alternate when both wait. The pick moves round the tags in order and is
held until it is taken, so a ready tag is picked within 255 picks. A cooling
quad becomes ready within nine advances. A quad without a color slot is not
ready, and it waits for qm_resolve to bind its context. A quad behind a
late-tested quad leaves the late line four cycles after that quad's retire
handshake, and it is then ready or cooling.

The hold costs dispatch cycles only while returns arrive in nearly every
cycle. It is the only case in which qm_order refuses a quad with tags and
queue room to spare.

4 Special Cases
===============

4.1 Frame-end hold
------------------

When a tile start carries ``QM_TF_LAST``, the newest quad of that tile is
held in the dispatch queue while the tile has no color slot. It leaves when
a later quad is accepted or when the slot is bound. After the tile end it
stays until the slot is bound. The quad that returns last therefore belongs
to a tile that already owns a slot, so at most two tiles remain to be stored
when it retires. A quad already offered to the shader is never withdrawn.

4.2 Stray returns
-----------------

A return whose tag is not in flight (not dispatched, or returned already) is
dropped. ``or_ax_stray`` pulses two cycles after the return handshake.
``s_ret_tready`` stays high.

4.3 Abort
---------

``ax_abort`` is registered before it reaches the state of the unit, so the
clear runs one cycle behind the port. While ``ax_abort`` is high, qm_order
accepts and drops input from qm_zs, drops every return, and clears its
chains, ready tags, bindings, tile state and tag allocator. ``or_rt_valid``
is low while ``ax_abort`` is high and in the cycle after it falls.
``zs_or_ready`` is low in that cycle too, because the last clear is still
running. A dispatch beat already offered to the shader is held until it is
taken, and no other quad is dispatched. The in-flight bits are kept, so
``or_idle`` rises only when every dispatched quad has returned, and at the
earliest two cycles after ``ax_abort`` rises. A binding that arrives in the
cycle after ``ax_abort`` falls is kept. The unit then starts from tag 0
again.

5 Storage
=========

The arrays of the unit are listed below. Every per-tag array in flops is
read at two computed addresses at most, the return tag and the registered
pick. The head, tag context, in-flight and cooling arrays are read at the
tag of the return beat and the others at the registered return tag, so each
read multiplexer starts at a flop or at an input port.

===================== ============ ======= ==================== ===================
Array                 Entries      Bits    Implementation       Module
===================== ============ ======= ==================== ===================
return payload        256          356     ``qm_ram_1r1w``      ``qm_order_retire``
quad attributes       256          26      ``qm_ram_1r1w``      ``qm_order_retire``
chain tails           1,024        8       ``qm_ram_1r1w``      ``qm_order_chain``
chain tail valid      1,024        1       flops                ``qm_order_chain``
successor             256          8       flops                ``qm_order_chain``
tag context, position 256          2 + 8   flops                ``qm_order_chain``
head, successor valid 256          2       flops                ``qm_order_chain``
returned, cooling     256          2       flops                ``qm_order_retire``
late wait             256          1       flops                ``qm_order_retire``
nothing to write      256          1       flops                ``qm_order_retire``
pixel coverage        256          4       flops                ``qm_order_retire``
in flight             256          1       flops                ``qm_order``
tile end order        4 x 4        1       flops                ``qm_order``
cooling line          9            1 + 8   flops                ``qm_order_retire``
late line             4            2 + 8   flops, 16 more in    ``qm_order_retire``
                                           stages 1 to 3
retired tag ring      256          8       flops                ``qm_order_alloc``
===================== ============ ======= ==================== ===================

6 Parameters
============

The parameters below exist to shrink the unit for the proof. The default
values are the only ones used in the block.

============= ======= ===============================================
Parameter     Default Meaning
============= ======= ===============================================
``TAG_BITS``  8       log2 of the number of tags
``POS_BITS``  8       quad position bits tracked per chain
``CTX_BITS``  2       context bits tracked per chain
``OUT_DEPTH`` 4       dispatch queue entries, a power of two
============= ======= ===============================================

7 Verification
==============

7.1 Unit test
-------------

The unit test ``dv/unit/order`` drives qm_order from a tile generator, a
color-slot binder and a shader model, and checks every dispatch and retire
against a C++ model of the chains. It covers random return order, long
chains at one position, 256 quads in flight, tile ends behind pending quads,
late bindings, stray tags, backpressure, abort with a full scoreboard and
reset in mid-traffic. A contention phase returns a quad in every cycle in
which one is due, so fresh returns meet queued quads at the retire port. A
tile-end phase runs 400 tiles of six quads on both slots with a return in
every cycle, so that tile ends of the two slots wait at the same time.
Half the quads are late-tested, and the test sends a late result three
cycles after every retired quad, in which a late-tested quad fails every
sample one time in three.

With ``or_rt`` always ready, the test requires the following:

- a quad that returns at the head of its chain with a slot, 8 cycles or more
  after the retire of the quad before it, at any time after the retire of a
  quad with nothing to write, or within two cycles after the retire of a
  late-tested quad, retires exactly 2 cycles after the return, also while
  queued quads are ready (at least 100 such returns per seed)
- a quad linked behind another that has something to write retires at least
  10 cycles after it, unless that quad is late-tested and the quad behind it
  returned within two cycles after its retire (at least 100 such quads per
  seed)
- at least 200 quads per seed retire within 10 cycles of a quad with nothing
  to write before them, and at least 5 of them return within 8 cycles of its
  retire and retire 2 cycles later, and the same 5 for quads behind a quad
  that failed the late test
- at least 5 quads per seed return within two cycles after the retire of a
  late-tested quad that writes and retire 2 cycles later
- while a queued quad has been ready for five cycles or more, a queued quad
  or tile end retires within 279 cycles
- every queued quad retires within 1,032 cycles of becoming ready
- a tile end made ready by the selection of its tile's last quad retires
  before every tile end made ready later in the same way, checked against
  each tile end still waiting (at least 20 such tile ends per seed)

A stream phase returns one quad per cycle at the head of its chain for 1,500
cycles while the quad behind a late return waits. There the wait limit must
be reached and hold quads at the input, and no return may lose the bypass.

The results of seeds 1 to 3 of the current RTL (``make test``, unit
``order``) are listed below. Every seed passed.

=================================================== ==================
Figure                                              Seeds 1 to 3
=================================================== ==================
checks                                              978,709 to 1,050,031
returns at the head with a slot                     9,856 to 10,624
quads retired within 10 cycles of a quad with       1,823 to 1,949
nothing to write before them
of them returned within 8 cycles of its retire and  43 to 61
retired 2 cycles later
the same two figures behind a quad failing the      1,126 to 1,219,
late test                                           31 to 36
quads returned within two cycles after the retire   20 to 23
of a late-tested quad that writes, retired 2
cycles later
longest ready time of a queued quad                 162 to 176 cycles
longest run without a queued retire                 36 to 37 cycles
tile ends retired while another ready tile end      34 to 43
waited
=================================================== ==================

7.2 Checker
-----------

The checker ``dv/sva/qm_order_sva.sv`` keeps a shadow state of every tag and
asserts that a retired quad was returned and not yet retired, that no
earlier accepted quad at its position and context is pending, that its
context holds a slot, that a tile end leaves no quad of its context behind,
that tags are unique and dispatched once and in accept order, that the unit
reports idle only when every accepted quad has retired or been dropped by an
abort, and that stray pulses match. It also asserts that
``or_ax_slot_wait`` is high exactly when the shadow, three cycles earlier,
held a returned quad without an earlier pending quad at its position, in a
context that had no slot two cycles earlier, which is the timing of section
3.5. That check starts six cycles after reset or an abort, and it runs in
simulation only, not in the proof of section 7.3. Because the dispatch queue
is first in, first out, accept order at one position is dispatch order.

7.3 Proof
---------

The formal harness in ``dv/formal/order`` runs the same checker on qm_order
with two contexts of two positions each. Only the kind, context, position,
``QM_TF_LAST`` and late fields and one sample of the mask of the input, the
tag of a return, one sample of the late pass mask and the replay request are
free. In
the full environment the shader may return any tag at any time and
``ax_abort`` may rise in any cycle, and it falls only when ``or_idle`` is
high. The narrow environment has no abort and returns only quads that are at
the shader. The tasks are listed below. ``make formal`` runs ``quick`` and
``kind``.

========== ================= ============ ====== =====================================
Task       Engine            Environment  Tags   Result
========== ================= ============ ====== =====================================
kind       smtbmc bitwuzla   full         4      proved by k-induction at depth 2
kind8      smtbmc bitwuzla   full         8      proved by k-induction at depth 2
quick      smtbmc bitwuzla   narrow       4      no failure in the first 12 cycles
bmc        smtbmc bitwuzla   full         8      bounded, not run on this version
nbmc       smtbmc bitwuzla   narrow       8      bounded, not run on this version
nsmall     smtbmc bitwuzla   narrow       4      bounded, not run on this version
========== ================= ============ ====== =====================================

Each task is run from the repository root with
``sby -f dv/formal/order/qm_order.sby <task>``.

The proof tasks show that a quad retires only after it has returned and
only once, never while an earlier quad at its position and context is
pending, and only with a slot, that a tile end leaves no quad of its context
behind, that the unit is idle only when every accepted quad has retired or
has been dropped by an abort, and that tags are unique and dispatched once in
accept order. Together these mean that every dispatched quad of a job that
is not aborted retires exactly once, in dispatch order at its position.

The ``kind`` and ``kind8`` tasks add lemmas that tie the design state to the shadow state:
the place of every tag (free counter, retired ring, release delay, link
stage, dispatch queue, in flight, returned, retire stage), the counters, the
accept order, the head and successor of every pending quad, the tail of every
chain, the context counts and tile ends, the bindings, the pick, the copies
of the pick and the return tag in the chain table, and the head, context,
in-flight and cooling bits read early for the return. The cooling marks, the
cooling and late lines, the pixel coverage, the nothing-to-write flags, the
replay request of qm_blend and the wait hold carry no lemma, because they
only withhold a quad from selection or from accept. The tile end order
carries none either, because it only chooses among ready tile ends, and an
order word that no reset or tile start produces falls back to the lowest
ready context. Outside an abort each tag
is in exactly one place. During an abort only the lemmas on tags in flight,
the dispatch queue and the copies are kept, and the clear brings the
unit back to a state in which all lemmas hold.

The properties hold at every size for the following reasons. The unit
compares tags only for equality and uses them as indices, apart from the
free counter and the start of the pick, which choose the tag that is used
but do not affect the properties. Every lemma is a statement about each tag,
pair or triple of tags, or chain, so a larger size changes the number of
instances of a lemma and not its form, and the step that preserves one
instance reads only the tags named in that step. The proofs at four and
eight tags cover the steps in which up to eight of those tags are distinct.
The size of the dispatch queue enters only through its count, which a lemma
bounds directly. This is an argument, not a proof of the parameterized
design.

7.4 Blend latency at the top level
----------------------------------

The ``blend_latency`` test of the top-level testbench measures the cycles
from the return handshake of a quad to its color-slot write. A quad is
counted when no earlier quad at its tile and position is pending at its
return, and the Interface Specification, section 3.3, limits a counted quad
to 12 cycles. A quad that returned while such a quad was pending is reported
apart, measured from the end of the pending quad to its own write. No limit
is set for these.

The matrix was run on main at f93517f with the qm_blend and qm_zs_late
changes of d0b7fe6 and 7365c6c, after ``make top-build``, with
``build/top2/sim +test=blend_latency +format=F +shader=L +insts=N +seed=S``
for both formats, the short and long shader latency, one and four instances
and seeds 1 to 5 (40 runs), and with ``+late=1`` on one and four instances
for each format (4 runs). Every run passed. The two runs with four
instances, the short latency and seed 5 were repeated on 7365c6c and passed.
The figures over all states are listed below.

================================ ====== ========= ======== =======
Group                            Runs   Quads     Above 12 Worst
================================ ====== ========= ======== =======
counted                          40     2,669,815 0        12
counted, ``+late=1``             4      221,992   0        12
behind a pending quad            40     198,185   15,376   86
behind a pending quad, ``+late`` 4      786       474      78
================================ ====== ========= ======== =======

Every counted quad was written exactly 12 cycles after its return. The
quads behind a pending quad are distributed as shown below.

============= ================== ===================
Cycles        Quads, 40 runs     Quads, ``+late=1``
============= ================== ===================
1 to 9        20                 11
10            1,422              79
11            151,067            176
12            30,300             46
13            8,371              23
14            2,706              16
15            1,005              15
16 to 20      948                77
21 to 30      373                67
31 or more    1,973              276
============= ================== ===================

The worst quad behind a pending quad (RGBA16F, short latency, one instance,
seed 2) is quad (2, 0) of tile (1, 2). It returned at cycle 68,214, three
cycles before the quad ahead of it at its position, so it was queued behind
its chain. The retire port took 86 other quads before it was picked, and it
was written 86 cycles after the end of that quad. The worst of the
``+late=1`` runs (RGBA16F, four instances) is quad (2, 0) of tile (2, 0) at
78 cycles. It returned one cycle before the quad ahead of it retired and
failed the late test, and it waited for the pick in the same way.

Before the change of qm_blend Unit Description, section 5 that parks a tile
end behind the interlock buffer, the two runs with four instances, the short
latency and seed 5 wrote three counted quads at the start of tile (0, 2) 21,
47 and 73 cycles after their return. The end of the previous tile sat in the
retire stage while qm_blend held it for its buffer, so the returns of the new
tile lost their fresh bypass and were queued.
