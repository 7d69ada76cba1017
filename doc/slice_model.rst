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
slice_pipe.m describes the tag pipeline cycle by cycle, with its issue
windows, set interlock, port slots, issue order and stash share,
reservations at issue, replays, way locks and ECC correction writes, and
keeps the same tables and data rules. ``make model``
translates both with rumur, compiles them and runs each on one thread with
limits of 300 seconds and 4 GiB. The pipeline model is translated and run
once for each of its nine plans (section 2.2), and each run has the full
limits. The search is exact. It uses the symmetry
of lines, write-back entries and (in the message model) MSHRs, and no hash
compaction. The target fails on a
property violation, a deadlock, a cover point not reached, a time-out, a
memory limit or a missing tool. The models are not part of CI.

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

slice_pipe.m runs one clock rule per cycle and follows the issue stage of
section 16.3 of the specification. Stages are counted from the issue cycle.
An op decides and updates every table three cycles after it issues, pushes
its correction write into the queue six cycles after it issues, and keeps
its set interlocked for seven cycles, so two ops of one set never issue
closer than eight cycles apart. A tag write (stage 5) or a late data write
(stage 8) takes the port slots of the op issued four cycles later, and the
issue stage reads them from the ops of the last four cycles, as the
reservation table of the slice does. Set 0 holds both lines. Set 1 stands
for every other set of the slice, and each op of set 1 visits a set of its
own. Memory, the write-back buffer, responses and the arrival of requests
run between clock rules in any order.

Each class reaches the issue stage through a window of two entries, kept
oldest first and closed up behind an entry that issues. An entry is
eligible when every condition of the following table holds, and the oldest
eligible entry is the window's candidate.

============  ================================================================
condition     met when
============  ================================================================
set free      no op issued in the last seven cycles and no queued correction
              has the entry's set
port slots    no tag write or late data write of the op issued four cycles
              earlier falls on the entry's tag read or early data access
reservations  a response slot, a pending entry and a correction-queue entry,
              a write-back entry for a write and an MSHR for a read or a
              partial write
order         no older entry of the same window has the same set
============  ================================================================

The following table gives the issue order, highest first, and what each op
needs at issue beyond the conditions above.

===  =================================================  ============================================
row  op                                                 needs at issue
===  =================================================  ============================================
1    correction write                                   its set free of ops, and its early data slot
2    waited stash candidate, while nothing is owed      as any request, even with a fill or replay
                                                        on offer
3    fill                                               a response slot, a write-back entry and an
                                                        unlocked way in its partition when it
                                                        installs
4    replay                                             a response slot, and a write-back entry for
                                                        a write
5    waited stash candidate, while a fill is owed       no fill or replay on offer
6    host and stash candidates in turn                  no fill or replay on offer
===  =================================================  ============================================

A fill or replay is on offer for an MSHR that holds a returned fill or a
parked request while its set is not blocked. The blocked bit is the
slice's registered one. It misses the op issued in the previous cycle, so
an offer can be turned away once for its set. Fills are offered ahead of
replays and the lowest MSHR first. A waited stash candidate that issues
while a fill or replay is on offer sets the owed flag, and the next fill or
replay to issue clears it, whichever MSHR it belongs to.

Two registered claims keep write-back entries for ops that would otherwise
lose them. The write-back claim is set by a fill or replay on offer that
needs an entry and finds none. It stays set while such a fill or replay is
on offer, until one of them issues with its entry, and while it is set no
write of either window issues. The host claim is set by a host write that
has waited AGE_LIMIT cycles while no entry can be reserved. It stays set
while such a write waits, until a host write issues, and while it is set no
stash write issues. A host read is stopped by neither claim.

The slot hold has no gate in the model, as in the slice. Every op but a
correction reads the tag in its issue cycle and needs the lookup slots, so
no such op can issue in a cycle whose slots a waited stash entry lacks.

The queue holds eight corrections and issues one at a time, and the next
one issues after the previous one has passed its compare stage. Every op
but a correction reserves a queue entry at issue and keeps it until its
push stage has passed, as the slice counts it. The stash class issues
full-line writes only, and these take no MSHR. The response queue holds two
responses and drains at any time. Every need at the compare stage must have
been reserved at issue, and a stall after issue or a push into a full queue
is reported as an error.

A data error strikes one valid way per run, either a flipped bit or an
uncorrectable word. A read hit on a flipped bit returns corrected data and
pushes a correction write of the line. A read hit on an uncorrectable word
answers SLVERR, loses the line's dirty bytes and pushes a correction write
that poisons the way. A partial write that hits such a word is not merged.
Its bytes go to the buffer over the bytes of an older entry of the line in
flight, the line loses its dirty bytes, and a correction write poisons it.
A consume-read of the word answers SLVERR and drops the line, and a dirty
victim with the word is dropped without a write-back. An error strikes only
while stages 1 and 2 are empty. Issue reads no error state, so an error
that strikes between issue and compare acts as one that struck before the
issue.

The model checks one plan per run, chosen by the constant PLAN. Plans 0 to
3 check the data rules with a queue that never fills. They have three
requests of set 0 of any kind, line and requester (two in runs with an
uncorrectable word), one failed memory read and no op of set 1. Plans 4 to
7 check the queue at its limit. They have two host requests of set 0
(reads, full-line writes and byte writes), no failed memory read, and a
burst of eight ops of set 1. The burst starts in any cycle and takes every
issue slot that a correction leaves until it ends. Its ops need and take no
port slot. The head correction may also wait any number of cycles before
it issues, as it does in the slice while its data port slot is taken, so
that the queue can fill. Plan 8 checks the issue stage across sets and the
stash share. It has a host read and a stash full-line write of set 0, one
request of set 1 in either window (a host read or write, or a stash write)
and the burst, with no data or memory error. In any cycle the entry of set
1 may be held by its own set.

Plans 0 to 7 are split by the data error that a run can meet and by its
first request, so that each run stays within the time limit. The following
table gives the split. The runs of each group of four together have every
run of the one plan that they replace, because a run meets at most one data
error and its first request either reads or writes. Runs with no data error
are checked in both plans of their first request.

====  =============  ==================  =====================
plan  checks         data error          first request
====  =============  ==================  =====================
0     data rules     flipped bit         read
1     data rules     uncorrectable word  read
2     data rules     flipped bit         write
3     data rules     uncorrectable word  write
4     queue limit    flipped bit         read
5     queue limit    uncorrectable word  read
6     queue limit    flipped bit         write
7     queue limit    uncorrectable word  write
8     issue stage    none                any
====  =============  ==================  =====================

The model counts no ages. A stash entry may reach STASH_WAIT at any time
after it arrives, the oldest first, in plan 8. A host write may reach
AGE_LIMIT at any time after it arrives in plans 0 to 3 and 8, but only in a
state in which the host claim is set or the ops up to compare reserve as
many write-back entries as are free. Only the host claim reads the age of a
host entry, and in every other state the next clock leaves the claim clear
whatever the age, because entries are freed but never taken between clocks.
The restriction therefore removes no behaviour of the claim. Plans 4 to 7
have no stash request for the host claim to stop, and their host writes do
not age.

3 Size
======

Both models use the smallest size at which requests collide. The following
table gives it.

===========================  =====  ==================================================
item                         size   note
===========================  =====  ==================================================
sets with lines              1
ways                         2
lines                        2      both in set 0
other sets                   8      pipeline model, plans 4 to 8, one op each,
                                    and one request in plan 8
issue window                 2      pipeline model, entries per class (4 in the
                                    slice)
pipeline stages              8      as in the slice
correction queue             8      as in the slice
MSHRs                        2
pending entries              2
write-back entries           2
requesters                   2      two requests outstanding each
bytes per line               2      enough for partial writes and overlays
requests per run             3      any mix of kinds, lines and requesters, 2
                                    in runs with an uncorrectable word, 2
                                    host reads and writes in plans 4 to 7,
                                    and a host read and a stash write in
                                    plan 8
failed memory reads per run  1      none in plans 4 to 8
data errors per run          1      pipeline model only, a flipped bit or an
                                    uncorrectable word by plan, none in
                                    plan 8
response queue               2      pipeline model only
===========================  =====  ==================================================

Eight ops of other sets fill the queue by themselves, and with an op in
each of the seven reserving stages the reservation limit is met while the
queue still has room. A window of four entries would hold no more than the
three requests of a run, so two entries per class are enough to let an
entry of set 0 and an entry of another set pass each other.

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
* In the pipeline model, no request is answered while an older request of
  the same requester to the same line is outstanding, every request waits
  in exactly one window entry until it issues, and the entries of a window
  stay packed from the oldest.
* A fill for an MSHR that is not waiting, a B response for an entry that is
  not in flight, and a memory read for an MSHR with a read outstanding are
  errors.
* At most one MSHR and one way hold each line, and at most one entry of a
  line is in flight and one waiting.
* Poisoned lines are never dirty, and pending entries belong to live MSHRs.
* No reachable state is without a move (the checker's deadlock check).

The pipeline model also checks the correction queue.

* No correction write is pushed into a full queue, and the corrections
  queued and the entries reserved by ops that have not yet pushed never
  exceed eight.
* At most one op of set 0 is between issue and compare.
* No correction is lost or duplicated. A correction of set 0 finds its way
  still holding the line it was made for, a data correction finds the
  flipped bit and a poison correction the uncorrectable word, and no way
  has two corrections queued.
* The poison is kept through a write merge. A way whose uncorrectable word
  has been found by a read or a partial write is poisoned, or its poison
  correction is in the pipeline after compare or in the queue. Reads of the
  line must answer SLVERR by the rule of section 1, and the check at the end
  of the run finds the written bytes in memory.

Every change of state except the end of a run makes progress (a request
issued, taken or answered, a message sent or consumed, or a pipeline stage
advanced), so the state graph has no cycle except through the end of a run
and clock cycles that change nothing. With the deadlock check, every run
therefore reaches its end, where every request has been answered. This
argument is not checked by the tool. The checker's liveness pass checks a
weaker property, that every reachable state can still reach the end of its
run. It needs more than the time limit of ``make model``, so the property
holds trivially unless CHECK_ENDS is set to true. The following table gives
the results of ``make model MODEL_SET=CHECK_ENDS=true MODEL_TIME=1200`` on
the message model and on the earlier pipeline model, whose issue stage took
the head request of each class and wrote the tag in stage 4. The pass was
not run on the present pipeline model.

==============  ==========  ========  ========
model           states      error     run time
==============  ==========  ========  ========
slice_msg.m     1,658,065   none      161 s
slice_pipe.m    2,556,036   none      302 s
==============  ==========  ========  ========

The pipeline model must also reach each of the following states in the
plans given, or the run fails. In the other plans the condition of the
cover point is met at once.

=====================================================  ==============================  =======
cover point                                            state                           plans
=====================================================  ==============================  =======
queue full                                             eight corrections queued        4 to 7
request refused for want of a queue entry              a request of set 0 ready at     4 to 8
                                                       issue in every other way
poison correction behind other sets                    a poison correction of set 0    5, 7
                                                       queued behind one of set 1
data correction behind other sets                      a data correction of set 0      4, 6
                                                       queued behind one of set 1
entry of set 0 passes an older entry of another set    issue of the younger entry      8
entry of another set passes an older entry of set 0    issue of the younger entry      8
waited stash entry waits for its port slots            a waited stash entry eligible   8
                                                       but for its port slots
waited stash entry passes a fill or replay on offer    row 2 issues and sets the       8
                                                       owed flag
owed fill ahead of a waited stash entry                row 3 issues ahead of an        8
                                                       eligible waited stash entry
fill on offer turned away for its set                  a fill on offer whose set has   all
                                                       an op in flight
write-back claim raised                                the write-back claim set        0 to 3
host write claim raised                                the host claim set              0 to 3
=====================================================  ==============================  =======

The following table gives the results of one ``make model`` run, which
passed. The run times were measured on one thread of an eight-thread
machine shared with other jobs (load average 12 to 22), and they vary with
its load. Every run found no property violation and no deadlock, and
reached every cover point of its plans. An owed replay ahead of a waited
stash entry was not reached, and the model has no cover point for it.

==============  ==========  ===========  ========  ========
model and plan  states      rules fired  run time  result
==============  ==========  ===========  ========  ========
slice_msg.m     1,658,065   5,410,865    104 s     no error
slice_pipe.m 0  885,750     2,286,724    66 s      no error
slice_pipe.m 1  526,847     1,243,633    63 s      no error
slice_pipe.m 2  1,230,504   3,446,649    84 s      no error
slice_pipe.m 3  677,331     1,746,022    46 s      no error
slice_pipe.m 4  648,117     2,216,316    71 s      no error
slice_pipe.m 5  696,621     2,414,474    70 s      no error
slice_pipe.m 6  1,125,740   3,849,370    111 s     no error
slice_pipe.m 7  1,222,748   4,245,686    125 s     no error
slice_pipe.m 8  521,397     1,559,650    45 s      no error
==============  ==========  ===========  ========  ========

The nine runs of the pipeline model took 681 s of checking in all, and the
whole target 18 minutes with translation and compilation. In an earlier
series of the same plans on the machine at a load average of 13 to 19, the
slowest run was plan 6 at 163 s, which leaves about half of MODEL_TIME. The
pipeline model in one run of three plans, before the split, reached
4,868,486 states in 689 s.

5 What the models leave out
===========================

The models leave out the following, which the slice testbench must cover.

* more than one set of lines, so the reservation table never refuses an op
  of set 0 for want of an MSHR or buffer entry, and the bypass of empty
  queues does not occur
* more than three requests in a run, and more than two outstanding per
  requester
* a flipped bit and an uncorrectable word in one run, and three requests
  beside an uncorrectable word
* tag and state ECC, the maintenance walker, and scrub of the lines' own set
* write-back errors (a B response with SLVERR)
* RRIP, which is replaced by a free choice among the legal victims
* the non-temporal hint, isochronous priority and the arbiter's aging (the
  host and stash candidates take turns)
* consume-reads in overwrite-oldest rings, which act as plain reads
* coalescing of write-backs into bursts (one B response per entry)
* reset in mid-operation
* bypass writes in the pipeline model (they are in the message model)
* maintenance and scrub visits in the pipeline model, so rows 6 and 8 of
  the issue order and the claim of a visit that writes back do not occur
* the host-read pool of MSHRs (HOST_RD_MSHRS), because the stash class
  issues only full-line writes, which take no MSHR
* the round-robin order of fills and replays on offer, which are offered
  lowest MSHR first

The ops of the burst are reduced to what the queue sees, and the following
is left out of them for the reasons given.

* They hold no MSHR, pending entry, buffer entry or response slot. Each of
  these is a count that the issue stage compares with the reservations of
  the ops in flight, as it does for the queue, so other sets can only make
  an op of set 0 wait at issue, which plans 4 to 7 show through the queue.
* They always find a word to correct. An op that finds none returns its
  entry at its last stage, which leaves more room than the modelled op.
* They never visit a held set or one with an op in flight. Such an op waits
  at issue until the set's correction issues, which needs no reservation,
  so it only delays the requests behind it, and requests of set 0 arrive
  in the model at any time.
* They come as one burst, and no op of set 0 issues inside it. The burst
  can start in any cycle, so an op of set 0 can be in flight while the
  queue fills, can meet the limit after the burst, and can push its
  correction behind every correction of the burst.

Each plan leaves out the following, which another plan checks or which is
left out for the reason given.

* Plans 0 to 3 leave out ops of other sets and the stash share. No stash
  entry reaches STASH_WAIT, so the stash class issues in turn with the host
  class and the owed flag is never set.
* Plans 4 to 7 leave out consume-reads, bypass reads, the stash class,
  failed memory reads and the host claim. None of them pushes a correction
  that a host read or write cannot push, and plans 0 to 3 check them with
  the queue below its limit.
* Plan 8 leaves out data and memory errors, host requests of set 0 other
  than reads, and a second request of set 1.
* Each plan of 0 to 7 leaves out the data error of its partner plan, whose
  runs are otherwise the same, and the first request of the other kind.

The request of set 1 in plan 8 holds no MSHR, pending entry, buffer entry
or response slot for the reasons above, and finds no word to correct. It
takes the port slots of its template (none for a read, both for a write),
and the clock rule chooses in every cycle whether its own set's interlock
holds it, which covers every pattern of other ops in that set. Its writes
obey the claims although they hold no buffer entry, and a host write of set
1 can raise the host claim.

The stash share is checked in plan 8 only. The model's waited entry may be
younger than eight cycles in a trace, because a stash entry reaches
STASH_WAIT at any time after it arrives, which covers every real arrival
time and also earlier ones. At this size two things are never reached, and
the slice testbench must cover them.

* A write stopped by a claim. Both claims are raised in plans 0 to 3, but
  no run has a write that is ready in every other way while one is set,
  and plan 8 fills no buffer entry.
* The slot hold. It needs writes issued in four consecutive cycles, and
  plan 8 can issue at most three ops with writes within any four cycles.
  The model therefore has no check of the rule.

The slice frees the queue entry of a correction write in stage 4 and the
model frees it at compare, three cycles after issue. The model's queue
shows a push in the cycle of the push and the slice's a cycle later, so
the model does not count again the reservation of the op that has just
pushed, and the bound on the queued and reserved entries is the same as in
the slice.

6 Counterexamples
=================

Each counterexample below was found with one constant of a model set the
other way. The models now hold the fix. The following table gives the first
error that each model now reports with each of its constants set the other
way, from ``make model MODELS=model/NAME.m MODEL_SET=...``. The pipeline
model's runs stop at the first plan with an error. FIX_RESERVE was checked
with ``MODEL_PLANS='4 5 6 7'``, because the queue never fills in plans 0 to
3, and MERGE_OVER_BAD found no error in plan 0, which has no uncorrectable
word. The pipeline model's figures are those of this tree, and the message
model's were not run again.

===========  =====================  ===================================  ====  =========  ====
model        MODEL_SET              first error                          plan  states     time
===========  =====================  ===================================  ====  =========  ====
slice_msg    HIDE_SUPERSEDED=true   read returned a value that was             908,654
                                    never the latest (6.1)
slice_msg    OWN_LOCK_BLOCKS=true   deadlock (6.2)                             1,151,246
slice_pipe   ECC_HOLD=false         second correction of a way queued    0     453,339    40 s
                                    (6.3)
slice_pipe   FIX_RESERVE=false      correction dropped, queue full       4     206,788    17 s
                                    (6.4)
slice_pipe   MERGE_OVER_BAD=true    final contents differ from the       1     197,529    13 s
                                    reference (6.5)
===========  =====================  ===================================  ====  =========  ====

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

6.3 Correction write without the set hold
-----------------------------------------

The cases were found with ECC_HOLD set to false in slice_pipe.m, which issues
correction writes last and without the set hold. The first error that the
model reports is a second correction of one way.

1. A read of line L1 misses, and its fill installs L1 in way 0. Two more
   reads of L1 follow it.
2. A bit of way 0 flips.
3. The second read hits way 0, returns corrected data and schedules a
   correction write.
4. The third read issues before the correction write, finds the same
   flipped bit and pushes a second correction of way 0, so the one error
   is corrected twice.

With the check of duplicate corrections removed, the model reports a lost
correction instead. A consume-read of L1 takes the place of the second read,
issues before the correction write and drops L1, and the correction write
then finds way 0 without its line. An op that installs another line in the
way is worse, because the correction write puts the old data over it.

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

6.4 Correction pushed without a reserved entry
-----------------------------------------------

The case was found with FIX_RESERVE set to false in slice_pipe.m, which lets
an op issue without a queue entry for the correction it may push. It needs
the eight entries and the burst of plans 4 to 7.

1. A read of line L1 misses, and its fill installs L1 in way 0. A second
   read of L1 waits behind it.
2. Eight ops of other sets issue in the next eight cycles.
3. The second read issues right after them, while the head correction
   waits for its port slot. A bit of way 0 flips before the read reaches
   compare.
4. The read hits way 0, returns corrected data and schedules a correction.
5. When the read reaches its last stage, the eight corrections of the burst
   fill the queue, and the read pushes its correction into the full queue.

The slice reserves an entry for every op but a correction at issue, as
section 16.3 of the specification states.

6.5 Merge over an uncorrectable word
------------------------------------

The case was found with MERGE_OVER_BAD set to true in slice_pipe.m, which
merges a partial write into a line whose word is uncorrectable and clears
its poison, as for a good line.

1. A read of line L1 misses, and its fill installs L1, clean, in way 0. A
   write of byte 0 of L1 waits behind it for the set.
2. A word of way 0 becomes uncorrectable.
3. The byte write hits way 0. The merge writes the line back with new check
   bits, so the corrupt byte 1 becomes good data of a dirty line.
4. At the end of the run the cache holds the corrupt byte, which no write
   has written.

The slice cancels the merge, poisons the line with a correction write and
sends the written bytes to memory as a masked entry (section 6.3 of the
specification).

7 Decisions
===========

The specification's rules leave the following points open, and the models
take them as listed.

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
   fill. The fill stays on offer while it waits, so requests wait behind it
   and the replays that release the locks issue first.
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
11. A stash request needs two free MSHRs at issue in the message model,
    which is the rule that stash requests never take the last HOST_RD_MSHRS
    MSHRs at model size. In the pipeline model a stash full-line write takes
    no MSHR, as in the slice, and a full-line write whose partition has
    every way locked writes the line to the buffer.
12. The claims make the writes of a window ineligible, so the oldest
    eligible entry can be a read that passes a stopped write of another
    set.
13. Only a waited stash candidate that issues at row 2 while a fill or
    replay is on offer sets the owed flag, and any fill or replay that
    issues clears it. A stash op of row 5 leaves it set.
14. A correction write, of data or poison, uses the early data slot and
    writes neither the tag nor late data. Tag corrections do not occur.
15. A host write of set 1 in plan 8 counts as a write for the host claim.
    It raises the claim when it has waited and no entry can be reserved,
    and its issue clears the claim like that of a host write of set 0,
    although it holds no buffer entry.
