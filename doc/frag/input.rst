2.3 Acceptance
--------------

``s_tri_tready`` is low in reset, before the job starts and after the beat
with ``tlast`` has been taken, so beats of the next frame wait at the port
until the next job starts. Between these points the block takes one beat per
clock into a two-beat input buffer. Taking a beat is not yet accepting it.
The beat at the head of the buffer is handled in stream order by the rules
below, and a beat that may not be accepted yet stays at the head and holds
back the beats behind it.

The rules at the head are listed below in order of precedence.

==== ===================================================== ===========================================
Rule Condition                                             Action
==== ===================================================== ===========================================
1    a cut S is in force and the beat's sequence number    ``CUT_END`` is sent, and the beat stays at
     is at or above S                                      the head until binning resumes
2    the sequence number is not above the last triangle    the beat is dropped with cause 1
     or marker accepted in this frame
3    a triangle whose state handle is not below            the beat is dropped with cause 2
     ``st_count``
4    a marker                                              accepted, except while binning is frozen
                                                           and no cut is in force
5    a triangle                                            accepted when its sequence number is below
                                                           the window limit and binning is not frozen,
                                                           or when a cut is in force
==== ===================================================== ===========================================

The first beat of a frame is never dropped for its sequence number. A
dropped beat does not become the reference for the next comparison, so the
progress published to the other instances never moves backwards. A triangle
must not carry the sequence number 2^32 - 1, because neither the window
limit nor the cut can exceed it and the triangle would never be accepted.

A dropped beat that carries ``tlast`` still ends the frame. Every drop is
counted and sets the input error status. The causes are given below.

===== ==========================================================
Cause Meaning
===== ==========================================================
1     sequence number not above the previous accepted triangle or marker
2     state handle not below the job's state entry count
===== ==========================================================

After an abort the block takes and discards beats up to and including the
beat with ``tlast``, with ``s_tri_tready`` high throughout. When that beat
had already been taken before the abort, nothing further is taken.
