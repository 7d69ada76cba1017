.. ===========================================================================
.. slice_model.rst : protocol models of the slice miss handling
.. ===========================================================================

==========================================
Henley-LLC slice miss handling models
==========================================

1 Design
========

The miss handling of hly_slice is checked by two Murphi models in model/.
slice_msg.m describes it as messages between the lookup, the MSHRs, the
pending list, the write-back buffer and memory, with no notion of time.
slice_pipe.m describes the tag pipeline cycle by cycle, with its set
interlock, issue priority, reservations at issue, replays, way locks and ECC
correction writes, and keeps the same tables and data rules. ``make model``
translates both with rumur, compiles them and runs each with a limit of 300
seconds. The models are not part of CI.

Both models carry data. Every write takes a value that no other write has,
and a reference list per line records the writes and consumes in the order
the slice performs them. A write is performed when the slice answers it. A
read is correct when its line, as a whole, equals the reference value at
some point between its issue and its answer, which is the rule of section
6.1 of the specification for requests that overlap in time.

2 Contents
==========

2.1 Message model
-----------------

The following table lists what slice_msg.m contains.

==========================  ==================================================
part                        modelled behaviour
==========================  ==================================================
requests                    read, write (full line or one byte), consume-read,
                            bypass read, bypass write (full line or one byte)
lookup                      hit, secondary miss parking on the line's MSHR,
                            primary miss, full-line write install without a
                            memory read, reads served from the write-back
                            buffer, bypass write into the buffer
MSHRs                       one per line, waiting for a fill or replaying its
                            pending list, re-armed by a replay that misses
pending list                shared, kept in arrival order, replayed in order
fill                        victim choice, dirty victim to the buffer, install,
                            answer of the primary, non-installing fills
                            answering parked reads, poison on a failed read
write-back buffer           merge into a waiting entry, one entry in flight and
                            one waiting per line, supersede, overlay of
                            visible entries oldest first, send, B response
memory                      reads and writes on separate channels, reads taken
                            before or after any write in flight, one failed
                            read per run
way locks                   installed way locked until its last replay issues
partitions                  requester 0 allocates in both ways, requester 1 in
                            way 0 only, so that evictions occur
==========================  ==================================================

Requests of one requester reach the slice in issue order, and the slice
serves the two requesters in any interleaving. Each of the rules of section
16.3 of the specification is in the model: a superseded entry stays visible
until its B response unless the newer entry covers the whole line, a fill
that does not install answers the parked reads up to the first parked write
or consume-read, and a partial write that meets a poisoned line drops the
line and leaves a masked write-back entry.

2.2 Pipeline model
------------------

slice_pipe.m runs one clock rule per cycle. An op issues into stage 1, reads
tag and state in stages 1 and 2, decides and updates every table in stage 3
(compare), and leaves after the data stages 4 and 5 and the check stage 6.
With one set, the set interlock admits exactly one op at a time. Memory, the
write-back buffer, responses and the arrival of requests run between clock
rules in any order.

The following table gives the issue priority, highest first, and what each
op reserves at issue.

====================  =======================================================
op                    needs at issue
====================  =======================================================
correction write      nothing, and no other op issues while it waits
fill                  a response slot, a write-back entry when it installs,
                      and an unlocked way in its partition
replay                a response slot, and a write-back entry for a write
request, host class   an MSHR, a pending entry, a response slot, and a
                      write-back entry for a write
request, stash class  as the host class, leaving one MSHR for host reads
====================  =======================================================

The two request classes take turns. The stash class issues full-line writes
only. A read hit on a way with a flipped bit returns corrected data and
schedules a correction write of the line. The response queue holds two
responses and drains at any time. Every need at the compare stage must have
been reserved at issue, and a stall after issue is reported as an error.

3 Size
======

Both models use the smallest size at which requests collide. The following
table gives it.

===========================  =====  ==================================================
item                         size   note
===========================  =====  ==================================================
sets                         1
ways                         2
lines                        2      both in the one set
MSHRs                        2
pending entries              2
write-back entries           2
requesters                   2      two requests outstanding each
bytes per line               2      enough for partial writes and overlays
requests per run             3      any mix of kinds, lines and requesters
failed memory reads per run  1
data bit flips per run       1      pipeline model only
response queue               2      pipeline model only
===========================  =====  ==================================================

A run ends when every request is answered and every table and channel is
empty. The model then compares the cache and memory with the reference and
starts again from the start state. The message model also starts from a
state with one dirty line already written, so that three requests reach two
write-back entries of one line.

4 Properties and results
========================

The following properties are checked in every reachable state of both
models.

* Every answer to a read matches the reference as described in section 1, and
  an error answer follows a failed fill of its line.
* Writes are never answered with an error.
* At the end of every run, the cache (or memory, for lines not held or
  poisoned) equals the latest reference value of every byte.
* Every request that the slice has taken is held exactly once, as the
  primary of a waiting MSHR or in the pending list, until it is answered.
  An answer to a request that is not outstanding is an error.
* A fill for an MSHR that is not waiting, a B response for an entry that is
  not in flight, and a memory read for an MSHR with a read outstanding are
  errors.
* At most one MSHR and one way hold each line, and at most one entry of a
  line is in flight and one waiting.
* Poisoned lines are never dirty, and pending entries belong to live MSHRs.
* No reachable state is without a move (the checker's deadlock check).

Every change of state except the end of a run makes progress (a request
issued, taken or answered, a message sent or consumed, or a pipeline stage
advanced), so the state graph has no cycle except through the end of a run.
With the deadlock check, every run therefore reaches its end, where every
request has been answered. This argument is not checked by the tool. Its
own liveness check was tried and its proof pass ran past five minutes.

The following table gives the results of ``make model``. The run times were
measured on an eight-thread machine shared with other jobs, and they varied
with its load. Both models found no error.

==============  ==========  ===========  ==============
model           states      rules fired  run time
==============  ==========  ===========  ==============
slice_msg.m     1,658,065   5,410,865    86 s to 163 s
slice_pipe.m    1,585,585   5,814,258    28 s to 52 s
==============  ==========  ===========  ==============

5 What the models leave out
===========================

The models leave out the following, which the slice testbench must cover.

* more than one set, so the reservation table never refuses an op and the
  bypass of empty queues does not occur
* more than three requests in a run, and more than two outstanding per
  requester
* tag and state ECC, scrub and the maintenance walker
* write-back errors (a B response with SLVERR)
* RRIP, which is replaced by a free choice among the legal victims
* the non-temporal hint, isochronous priority and aging
* consume-reads in overwrite-oldest rings, which act as plain reads
* coalescing of write-backs into bursts (one B response per entry)
* reset in mid-operation
* bypass writes in the pipeline model (they are in the message model)

6 Counterexamples
=================

Each counterexample below was found with one constant of a model set the
other way. The models now hold the fix.

6.1 Superseded entry hidden from lookups
----------------------------------------

The case was found with HIDE_SUPERSEDED set to true in slice_msg.m.

1. A write of byte 0 of line L misses and arms an MSHR. A bypass write of
   byte 1 of L and a bypass read of L park behind it.
2. The fill returns SLVERR, so the partial write leaves byte 0 as a masked
   entry A, which is sent to memory.
3. The bypass write replays, misses and makes entry B for byte 1. B
   supersedes A, and A is hidden.
4. The bypass read replays, misses and re-arms the MSHR. It captures only
   B's byte.
5. Memory answers the read before it performs A. The bypass read returns
   the old byte 0.

The fix, now in section 16.3 of the specification, keeps a superseded entry
visible until its B response unless the newer entry covers the whole line.

6.2 Way lock blocking its own replays
-------------------------------------

The case was found with OWN_LOCK_BLOCKS set to true in slice_msg.m.

1. A read of line L from the requester whose partition is way 0 misses and
   arms an MSHR. A write of byte 0 of L and a full-line write of L from the
   same one-way requester park behind it.
2. The fill returns SLVERR and installs L poisoned in way 0, which it locks.
3. The byte write replays, meets the poisoned line, drops it and leaves a
   masked write-back entry.
4. The full-line write replays, misses and needs way 0, which its own MSHR
   still locks. No op can move, and the model reports a deadlock.

The fix lets a replay choose the way locked by its own MSHR. The lock keeps
other ops from evicting the line while its list replays, and the replays
themselves need no such protection.

6.3 Correction write overtaken
------------------------------

The case was found with ECC_HOLD set to false in slice_pipe.m, which issues
correction writes last and without the set hold.

1. A host write of byte 0 of line L1 misses and arms an MSHR. A host read
   of L1 parks behind it. A stash full-line write of line L0 waits, because
   only one MSHR is free.
2. The fill installs L1, dirty, in way 0. A bit of way 0 flips.
3. The parked read replays, returns corrected data and schedules a
   correction write of way 0.
4. The stash write issues first. It evicts L1 to the write-back buffer and
   installs L0 in way 0.
5. The correction write puts L1's old data into way 0, over L0.

The fix gives correction writes the top priority and holds the set until the
correction write issues.

7 Decisions
===========

The plan left the following points open, and the models take them as
listed. The slice design should follow them or report where it differs.

1. A normal write that misses on a line with buffer entries allocates. It
   takes its fill from the entries when together they cover the line, and
   otherwise reads memory under their bytes. It never merges into the entry.
   Bypass writes and partial writes that meet poison merge into a waiting
   entry.
2. A read whose visible buffer entries together cover the line is answered
   from them without a memory read, which extends "a read that hits a full
   entry".
3. A replay that re-arms its MSHR releases the MSHR's old way lock.
4. A fill for a partial write that returns SLVERR installs nothing and leaves
   the written bytes as a masked entry, as for a partial write that meets a
   poisoned line. The parked requests then replay and re-arm.
5. A consume-read of a poisoned line answers SLVERR and drops the line.
6. A request of a partition whose mask is empty takes the bypass path, so
   the models show it through bypass reads and writes.
7. A fill that installs waits until its partition has an unlocked way and,
   for a dirty victim, room in the write-back buffer. In the pipeline the
   issue stage checks the way locks, which are flops, before it issues the
   fill, so a blocked fill never holds the stage.
8. Every write reserves a write-back entry at issue, not only full-line
   writes, because a partial write that meets a poisoned line needs one at
   compare. At this size the models cannot show a failure without it.
9. A fill that does not install answers only its primary. The MSHR keeps the
   fill data, and the parked reads are answered from it one replay at a
   time, each with its own response slot, up to the first parked write or
   consume-read. Answering them all in the fill op would need a response
   queue of PEND_ENTRIES + 1 slots.
10. A consume-read that corrects a data error schedules no correction write,
    because it drops the line.
11. A stash request needs two free MSHRs at issue in the models, which is
    the rule that stash requests never take the last HOST_RD_MSHRS MSHRs at
    model size.
