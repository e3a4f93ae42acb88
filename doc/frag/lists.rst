5.7 List Writes
---------------

A list block is written in pieces with byte strobes, and no byte of a block is
written twice in a phase. Pieces of one block can share a burst address while
an earlier piece still waits for its B response, because their strobes never
overlap. This is the only case of two bin writes to one address in a phase
besides tile records. A piece is one burst of the beats that hold its bytes
and never crosses the block.

When a block closes, the rest of its entry area (up to byte 123) is written as
zero and the next block number is written to bytes 127:124 in the same burst.
In the last block of a list the bytes at and above the record's ``offset`` are
not written and are undefined. A reader must stop at ``offset`` in the
``tail`` block. The ``offset`` field is 16 bits wide and bytes 11:10 and
31:24 of a record are written as zero.

A tile record is written when its tile leaves the tail cache and at the end of
each binning phase. It is read back only on a re-miss of a tile whose record
write has its B response, as one 32-byte beat on the bin read class. A record
is therefore written several times in a phase, each write after the B
response of the one before.

The touched bitmap is written in full (8 KB, 64 bursts of 128 bytes) at the
end of every binning phase, also when it is all zeros.

The free ring must start on a 128-byte boundary. Ring entries are read 32 at a
time in aligned 128-byte bursts. A burst may include entries at or beyond the
producer index, which are read but not taken. The unit keeps the free count
(producer minus consumer) and the count taken in the epoch. A release adds the
count taken to the free count, so the ring is full at the start of each epoch
and the blocks of an epoch are the ring entries that follow those of the epoch
before. ``lw_ts_stop_req`` is high while the free count is below
``list_wm``. ``lw_ts_oom`` rises when a block is needed and none is free, and
it stays high until the abort.
