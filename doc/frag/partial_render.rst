9.1 Instances and bundle values
-------------------------------

With n active instances (1, 2 or 4 from the descriptor) the instances 0 to
n - 1 take part in the job and the bundles of the others are ignored. Every
field of a bundle is a flop, so each field below changes one cycle after the
event that sets it, and all instances read the same values in the same cycle.
The fields are driven as listed below.

========= ==============================================================
Field     Value
========= ==============================================================
phase     0 at job start, incremented at each barrier the instance reaches, 0 after the job
stop      set while binning when the instance's list or primitive blocks fall below a watermark, cleared by the release
abort     the instance's own abort, high until every unit is idle
frozen    set when the instance has frozen its input for a cut, or waits at its end-of-binning barrier, cleared when that barrier is passed
ended     the instance's input has ended (frame TLAST accepted)
active    high from job start until the job ends or is aborted
cutp      one above the last triangle accepted
winp      the largest of cutp, the last marker, and the sequence number waiting at the input
========= ==============================================================

An active instance that does not yet show ``active`` (its job has not
started) holds back every barrier and every cut, and counts as progress 0 in
the window limit.

9.2 Binning and the window
--------------------------

An instance accepts a triangle only when its sequence number is below the
limit L = min(winp) + W, where the minimum runs over the active instances
that have not ended and W is the descriptor's window. L saturates at
2^32 - 1, and it is 2^32 - 1 when every active instance has ended. The limit
is recomputed every cycle with a delay of three cycles after the sideband.
Because winp never decreases within a job, the delayed limit is never above
the exact one.

9.3 Stop, freeze and cut
------------------------

A stop request is raised only while the instance is binning, that is between
job start or resume and the increment of its end-of-binning barrier. It is
held until the release. After a release a new stop is raised only once the
watermark conditions have been seen clear, so the request of the finished
epoch never starts another partial render.

The cut is taken as follows.

1. In the cycle after any active bundle shows ``stop``, every binning
   instance freezes its input. It completes the triangle in progress and then
   shows ``frozen``. An instance that waits at its end-of-binning barrier
   shows ``frozen`` already.
2. In the first cycle t in which every active bundle shows ``active`` and
   ``frozen``, every binning instance takes the cut S, the largest ``cutp``
   of all active bundles in cycle t, ended instances included. Every cutp is
   constant while all instances are frozen, so every instance takes the same
   S. The cut is driven from cycle t + 3.
3. The instance bins its triangles below S. It stops at the first triangle or
   marker at or above S, which stays at the input, and sends ``CUT_END``, or
   it reaches its TLAST and sends ``FRAME_END``. Freeze and cut stay in force
   until the resume, and the cut takes precedence over the freeze.

An instance that has already sent ``FRAME_END`` ignores the cut.

9.4 Barriers
------------

An instance reaches its end-of-binning barrier when qm_list_wr reports that
the ``CUT_END`` or ``FRAME_END`` has been flushed and every binning write has
its B response. It reaches its end-of-render barrier when it has rendered all
its tiles and every tile store has its B response. In both cases it
increments its phase counter and waits.

A waiting instance passes the barrier in the first cycle in which every
active bundle shows ``active`` and a phase equal to its own. All active
instances therefore pass in the same cycle. An end-of-binning barrier is a
partial one when any active bundle shows ``stop`` in that cycle and at least
one active bundle does not show ``ended``, and a final one otherwise. A stop
raised after every instance has ended is dropped at the final render, because
nothing is left to bin. No stop can be raised while all instances wait, so every
instance takes the same kind. The render phase starts in the next cycle.

The events after a passed barrier are listed below, with the cycle of the
pass as t.

================================ ======================================================
Barrier                          Events
================================ ======================================================
end of binning, partial          partial render from t + 1, every rendered tile stored
end of binning, final            final render from t + 1
end of render after a partial    ``ts_bin_release`` at t + 1, stop, freeze and cut cleared at t + 1, ``ts_pi_resume`` at t + 2
end of render after a final      job done, phase 0 and ``active`` low, all at t + 1
================================ ======================================================

On the resume an instance whose input has ended sends ``FRAME_END`` again,
writes an empty touched bitmap and returns to its end-of-binning barrier.
The others continue from the item left at their input.

9.5 Abort
---------

An abort of any instance (software, an error response, out of memory) shows
in its bundle. Every other instance that runs a job and sees it requests an
abort of its own, so the job is aborted everywhere. An aborted instance
returns to idle with phase 0, clears stop, frozen and cut, and drops
``active``. The job is started again on every instance after abort done.

9.6 Properties
--------------

The protocol keeps the properties below, which a testbench can check at the
sideband and at the binning outputs.

1. The phase counters of two active instances that both show ``active`` never
   differ by two.
2. Every active instance passes each barrier in the same cycle, and all take
   the same kind.
3. At a partial end-of-binning barrier with cut S, every instance has binned
   exactly the triangles of its stream below S, over all epochs so far. At
   the final one it has binned every triangle of its stream.
4. Every instance that takes a cut takes the same value.
5. ``stop`` rises only while the instance is binning, and falls only at the
   release or an abort.
6. Four instances that raise ``stop`` in the same cycle, and a stop raised
   while another instance waits at its final barrier, both end in one partial
   render followed by binning or the final barrier, without deadlock.
