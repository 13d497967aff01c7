=========================================
Time deinterleaver DRAM protocol model
=========================================

1 Design
========

The ordering rules of the time deinterleaver's DRAM traffic are checked on a
Murphi model of its messages (model/tdi_msg.m) with rumur. The model holds the
branch slots of the master, an interconnect and DRAM that keep the AW, W, B,
AR and R channels in order per ID with any delay, SLVERR on B and R, and a
restart that can begin at any time. The rules modelled are those of the Time
deinterleaver specification, sections 3.2, 5 and 7, as built in rtl/tdi/. A
message that the master's state does not expect stops the checker with an
error.

The model is checked by make model (section 7). It is not part of CI.

2 Model
=======

2.1 Master
----------

Each branch has two write slots (free, full, sent, done), a head pointer for
in-order release, a ring write and read pointer, a count of ring slots written
OKAY and not yet read, and two read slots with their valid flags. Write and
read selection follow section 5 of the Time deinterleaver specification: a
waiting retry first, then the lowest branch, the older write slot first. A
burst passes through a selected stage, an address stage whose valid stays up
until its handshake, and a queue of outstanding bursts that is matched
against the responses in order.

Visits are taken in branch order, one rule per burst of visits. A visit fills
the next write slot, which must be free, and once the branch holds DEPTH
bursts it empties the read slot of the burst written DEPTH bursts earlier,
which must hold its data.

2.2 Interconnect and DRAM
-------------------------

Addresses and write data enter their own queues. A write is performed once
its address and data are both present, and its response is queued. A read is
performed from the head of the read address queue at any time, before or
after any write, because the two IDs are not ordered against each other. A
write answered with SLVERR leaves the DRAM cell spoiled, and a read answered
with SLVERR carries no data.

2.3 Restart
-----------

One restart rule stands for every cause in the specification: a response
timeout, a failed input check, a change of M and enable cleared. A write error
on the last allowed attempt starts the same sequence. During the drain no
burst is selected, an address already raised completes its handshake, write
data of issued addresses is still sent, and every response is taken and
discarded. The drain ends when no burst is outstanding, selected, raised or
waiting for its data. The branch state is then cleared, and every word left in
the DRAM is marked stale.

2.4 Sizes
---------

The model sizes are listed in the table below. Each is the smallest at which
the requests of interest meet.

==============  =====  =======================================================
Constant        Value  Reason
==============  =====  =======================================================
BRANCHES        2      Two branches share the outstanding limits and the
                       lowest-first selection.
DEPTH           2      Branch depth in bursts. At a depth of one burst a branch
                       never has both write slots in flight.
RING            4      DEPTH plus the slack of two bursts of the specification.
MAX_OUT         2      Outstanding bursts per direction.
WR_RETRIES      1      Write retries.
RD_RETRIES      1      Read retries.
TAGS            8      Burst numbers wrap at 8, which must exceed RING so that a
                       stale ring word differs from the expected one.
ERRORS          2      SLVERR responses allowed in one run.
RESTARTS        2      Restarts allowed in one run.
==============  =====  =======================================================

3 Checks
========

The checks are listed in the table below. Every one stops the checker with an
error and a trace.

===========================================  ==================================
Check                                        Where
===========================================  ==================================
ring slot rewritten before its read          Write address load. The ring slot
                                             must have been read back, or never
                                             used in this fill.
read of a ring slot before its write OKAY    Read address load.
retry of a write or read that is not open    Retry address load.
write data from a slot not in flight         W data sent from the write slot.
write response for a slot not in flight      Write OKAY applied to a slot.
write or read response with nothing          Response arrival.
outstanding
response matched to another burst            Response arrival. Branch, ring
                                             slot and fill must match the
                                             oldest outstanding burst.
read data for a read slot already full       Read data applied to a slot.
words leave out of order                     Visit. The burst number must be
                                             the next one of the branch.
stale or spoiled word delivered              Visit. A word of an earlier fill,
                                             never written, or spoiled by a
                                             failed write and read back with
                                             OKAY.
interconnect empty after drain               Invariant.
outstanding matches the response queues      Invariant.
write credits, read credits                  Invariant. Outstanding, waiting
                                             retries and the selected burst
                                             stay within MAX_OUT.
deadlock                                     No rule, or only rules that leave
                                             the state unchanged, can fire.
output keeps flowing                         Liveness. From every state, a
                                             state in which a visit has just
                                             delivered a burst can be reached.
===========================================  ==================================

A burst that failed its last read attempt leaves as erased words, and the
visit accepts it in place of the expected burst.

The covers listed in the table below must each be reached, so the checks are
known to meet the cases they are written for.

================================================  ============================
Cover                                             Case
================================================  ============================
two writes of one branch open                     Both write slots in flight.
newer write OKAY while the older waits            Out-of-order completion
                                                  after a write error.
write retry waiting                               Write SLVERR with a retry
                                                  left.
read retry waiting                                Read SLVERR with a retry
                                                  left.
erased burst in a read slot                       Read SLVERR on the last
                                                  attempt.
both directions at the outstanding limit          Two writes and two reads
                                                  outstanding.
write and read of one branch in the interconnect  The two IDs race.
response discarded in a drain                     Response in flight at a
                                                  restart.
ring wraps                                        The write pointer passes the
                                                  end of the ring.
================================================  ============================

4 Decisions
===========

The following had to be decided to write the model:

* Words are abstracted to bursts, and one rule is one burst of visits to a
  branch. The write slot is checked when its first word is written and the
  read slot at every word, so the burst rule asks for both at once.
* A restart rule that is always enabled would hide every deadlock, so
  restarts and SLVERR responses each have a budget of two per run. The states
  after the budgets are spent are checked for deadlock and liveness.
* A write answered with SLVERR may or may not have reached the DRAM. The
  model spoils the cell, which covers both.
* The interconnect performs writes in the order of their addresses and reads
  in the order of theirs, and the two in any interleaving. Within one ID this
  is the AXI4 order, and the master never depends on more.
* Ring slot ownership and the fill of each burst are ghost state of the model,
  so the checks need no state in the master that the RTL does not have.
* Enable cleared is modelled as a restart, because the drain is the same and
  a new fill follows either way.

5 What the model leaves out
===========================

The following are not modelled, so the model says nothing about them:

* word and beat timing, WLAST, RLAST, per-beat RRESP, BID and RID;
* the response timeout counter itself, which only starts a restart;
* the fill (rounds before i x M), local branches and branch 51;
* the mode queue, frame_start, disc and the output queue;
* the visit pipeline cycle by cycle, with its pre-computed visit check and the
  shared write buffer read port (no pipeline model was built);
* reset by rst_n in mid-traffic, for which the integrator resets the
  interconnect port;
* limits above 2 outstanding, more than one retry, and depths other than two
  bursts.

6 Findings
==========

The model as checked finds no error in the rules of section 1. The first
version, at a depth of one burst, also passed, but a planted fault that
releases a newer write slot ahead of the older one survived it: at that depth
a branch visit waits for the previous burst to come back from DRAM, so both
write slots are never in flight and out-of-order completion is never reached.
The depth was raised to two bursts and the covers of section 3 were added.

A planted fault that drops only the waiting retries from the credit check
survived as well. New bursts are never selected while a retry waits, in the
model and in the RTL, so that term of the credit check cannot change the
outcome. The fault in the table of section 8 removes the whole credit check
instead.

With RING set to DEPTH, without the two bursts of slack, the ring check still
holds at burst granularity, because the visit that consumes the oldest burst
comes before the visit that fills the burst reusing its slot. The slack is a
margin in this model. The run is not part of make model.

By reasoning only: the visit check for the next visit is computed one cycle
ahead from branch state that does not yet hold the visit accepted in that
cycle. This is safe because consecutive visits go to different branches. A
build with BRANCH_COUNT of 1 would lose that guarantee, and no check guards
the parameter.

7 Results
=========

The results of make model are listed in the table below. The checker runs on
every hardware thread, so its time depends on the machine. The whole target,
with the planted faults of section 8, took under four minutes.

=========  ==========  ============  ========  ===================
Model      States      Rules fired   Time      Result
=========  ==========  ============  ========  ===================
tdi_msg    8,451,622   27,393,023    37 s      No error, 9 covers
                                               reached
=========  ==========  ============  ========  ===================

8 Planted faults
================

The faults listed in the table below are deliberate test bugs. make model
applies each to a copy of the model and fails unless the copy stops with the
listed error. Each trace is also a case for the unit testbench.

==============================  ===========================  ==================================
Fault                           Caught by                    Counterexample
==============================  ===========================  ==================================
ring_shorter_than_depth         ring slot rewritten before   RING of 1. The second write of a
                                its read                     branch reuses the slot of the
                                                             first before it was read.
newer_write_released_first      read of a ring slot before   Two writes of one branch, the
                                its write OKAY               older answered SLVERR, the newer
                                                             OKAY. The older ring slot is
                                                             offered to the reader before its
                                                             retry returns.
drain_ends_with_writes_open     write response for a slot    Write performed, restart, drain
                                not in flight                ends before its B. The B arrives
                                                             in the new fill.
drain_ends_with_reads_open      retry of a read that is not  Read issued, restart, DRAM
                                open                         answers SLVERR after the drain
                                                             ended. The stale R is taken as a
                                                             failure of the new fill.
responses_held_in_drain         deadlock                     BREADY low while draining. The
                                                             drain waits for a B that is
                                                             never taken.
write_without_credit            write credits                No outstanding limit on writes.
read_into_fixed_slot            read data for a read slot    Every read fills read slot 0.
                                already full, or deadlock
input_stops_after_restart       output keeps flowing         No visit after the first
                                                             restart, with deadlock detection
                                                             off, to show the liveness check.
==============================  ===========================  ==================================
