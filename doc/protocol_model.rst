==========================================
Quamash-TBR Sideband Protocol Model
==========================================

1 Model
=======

The barrier and partial-render protocol of the interface specification
(section 9) is checked in Murphi before and beside its RTL. The model is
``dv/murphi/qm_sideband.m`` and runs with ``make model`` (Debian package
rumur, verifier compiled with ``-O2 -mcx16``). It is not part of CI.

All instances run on one clock and read the same registered sideband, so the
model advances every instance in one synchronous step. The choice bits of a
step stand for what the environment decides in that cycle: input beats
present, flushes and renders finished, and watermarks crossed. One choice
raises the watermark of all four instances in the same cycle. A software
abort is a separate event between two steps. A choice bit that an instance
ignores in its current state is only ever left clear, because setting it
would repeat a successor that the clear bit already reaches.

A watermark can be crossed only by an instance that has binned a triangle in
the current epoch. This follows from the refusal of a region below its
watermark at job start: every buffer is full again after the release, so
blocks must be taken before it can fall below the watermark. The stop is
therefore raised again in the first epoch that binned anything after a
release, as the phase controller does.

Each instance holds its phase counter, its stop, frozen, ended and active
flags, its cut progress (one above the last accepted triangle), its last
marker, the latched cut, and its position in a fixed input stream. The window
progress is derived from these and from the beat waiting at the input, as the
specification defines it. Variables that have no meaning in a state (the
latched cut outside a partial render, the last marker after the input has
ended) are undefined, which keeps the state space small.

2 Properties
============

The model checks the properties below. Deadlock is checked by rumur's default
stuttering rule: a state from which every step leaves the state unchanged is
an error, unless every instance has finished or aborted.

===================================================== ==============================================
Property                                              Where it is checked
===================================================== ==============================================
no deadlock or stall of the whole system              rumur deadlock detection
every partial render holds exactly the triangles      assertion at each partial end-of-binning
below the common cut S                                barrier
every instance takes the same cut                     assertion at each partial barrier
no triangle is binned twice                           assertion at each acceptance
no triangle is drawn twice, every triangle is drawn   assertion at each end-of-render barrier,
once by the end of the job                            invariant at the end
a final render never runs beside binning              invariant
phase counters never two apart                        invariant
stop only while a job runs                            invariant
===================================================== ==============================================

3 Scenarios and Size
====================

Four instances run in every scenario. Sequence numbers are 0 to 4, every
stream has at most three beats, and at most three partial renders happen per
run. Scenarios 0 to 3 are each run with a window W of 1 and of 2, and
scenario 4 with W of 1.

======== ===============================================================
Scenario Streams
======== ===============================================================
0        interleaved triangles, one stream ending in a marker
1        one instance ends early with a high sequence number
2        one stream far ahead of the others
3        a marker far ahead of the triangles
4        two streams of three and two triangles, three partial renders
======== ===============================================================

A cover property counts the states in which a run has taken its third
partial render, so the run shows that repeated partial renders are reached
and not only allowed.

``make model`` explores 270,982 states with 1,374,769 rule firings and finds
no error, and the cover property is hit in 2,174 states. The verifier ran for
238 s on a machine shared with other jobs, of which 51 s were processor time
on its one thread. Rules whose choice bits change nothing are disabled, which
cut the firings per state from 96 to about five.
A first version with seven sequence numbers, three beats in every stream and
two partial renders per run did not finish in five minutes. The model
therefore leaves out longer streams, the refusal at job start (every instance
decides it alone from the same descriptor) and an abort raised in the same
cycle as other events. It also abstracts every unit's internal pipeline into
the choice of whether the instance progresses in a cycle.

4 Findings
==========

The model found one fault in the first version of the protocol. The last
instance to bin raised its stop request in the cycle in which it accepted its
TLAST. All instances then reached the end-of-binning barrier with a stop
present, although every instance had ended and no cut had been taken. The
specification now makes that barrier a partial one only while at least one
active instance has not ended (design review finding 21), and the phase
controller follows it.

The version with three partial renders per run found no fault. It was
written when the phase controller stopped waiting for both watermark inputs
to be seen low after a release, and it confirms that a stop taken in every
epoch that bins anything ends in the final render without deadlock.

The model also settled two choices that its writer had to make. The cut is
taken over every active instance, ended ones included, and markers move only
the window progress, never the cut. Both agree with the second review's
cases 15 and 18. Each scenario above is a case for the multi-instance
top-level tests, and the top-level tests ``partial_ended``, ``window`` and
``window_nomarker`` cover scenarios 1 and 2. Scenario 3 at the top level
(a far marker with a watermark) is not yet written.
