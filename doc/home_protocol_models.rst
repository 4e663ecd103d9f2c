=====================
Home protocol models
=====================

Two Murphi models check the home node where coherence and serialization can go
wrong. The message model follows the caching protocol, the I/O port's write
protocol and the home's pools one message at a time, with two caching agents
and the bridge as I/O requester. The pipeline model follows the request
pipeline clock by clock: the hazard CAM with its wait chains, the lookup, way
holds and way records, the bank's update queue with forwarding, the victim
choice and the eviction tracker. Both are checked exhaustively by rumur.

``make model`` builds and runs both from ``model/`` into ``build/model/``, the
message model once per scenario. A run fails on any assertion, invariant or
deadlock, and when it has no result after 300 seconds. ``make -C model
pipeline-rules`` runs the pipeline model once with each of its five pipeline
rules switched off, and passes only if each of those runs breaks an invariant
or an assertion.

Message model
=============

Contents
--------

The model has two caching agents with one-line caches per line, the bridge
with write tags and one read tag, and one home. The home keeps a hazard chain
per line, a one-way snoop filter with presence, unique and held bits, the
shared pool of one tracker with a reserve per port, the bridge write pool, the
refusal queue and the grant counts of every port, the data buffer's new and
old line of each bridge write, and memory with a B that arrives some time after
its burst. Every channel is an unordered bag of at most four messages.

The agents read (ReadShared, ReadUnique), upgrade (CleanUnique), store to a
unique line, and give lines up (WriteBack, Evict) within a budget of requests
and stores. The bridge runs a fixed list of operations per scenario, each
through request, retry and grant, data, completion and acknowledge, and may
abort one of them. One scenario also drops the I/O link in the middle of the
bridge's traffic.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Scenario
     - Bridge operations and sizes
   * - 1
     - One line. Write X, read X, write X on the same tag. Three agent
       requests, one store, one abort, one link reset.
   * - 2
     - Two lines in a one-way set. Strict writes to Y and then V on two tags,
       so that an agent's miss on Y must evict V while V may be blocked by
       the bridge. Two agent requests, one store, one abort.
   * - 3
     - Two lines in a one-way set, one write tag. Write Y, write V on the same
       tag, read Y, with read and write refusals at once. Two agent requests,
       one store, one abort.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Property
     - How it is checked
   * - Single writer
     - Invariant: an agent in a unique state is the only agent holding the
       line.
   * - Every read returns the last committed value
     - Every value is the number of the store or bridge write that made it.
       Data handed to an agent or to the bridge must equal the line's latest
       committed value, and every cached copy must hold it.
   * - No lost dirty line
     - At quiescence memory holds the latest value of each line unless an
       agent holds it dirty. A bridge merge never lands over stale data.
   * - Exact snoop filter
     - At quiescence the presence bits equal the agents' states.
   * - No lost tracker
     - At quiescence every pool is full and every reserve free.
   * - Expected messages only
     - Each receiver asserts on a message its state does not expect: a
       snoop for a line the agent neither holds nor gives up, a grant without
       a WriteBack, a retry without a request, an acknowledge or data that no
       transaction expects, a request on a tag the home still holds.
   * - Deadlock
     - Every transaction finishes: a liveness property requires that
       quiescence can be reached from every state, and a state without an
       enabled rule is reported.

Three home rules are constants of the model: a victim never has a transaction
(``VICTIM_SKIPS_BUSY_LINE``, design review row H1), a request on a tag whose
acknowledge is outstanding waits (``HOME_WAITS_ON_AGENT_TAG``), and grants to
the I/O port follow its refusal order over both lanes
(``IO_GRANTS_IN_REFUSAL_ORDER``). The runs with each of them switched off, which
should reach the case the rule guards, have not been made yet.

Left out
--------

* Credits of the data and response channels, beats, byte masks and poison.
  A write-partial is a merge of the bridge's value over the line.
* Errors and timeouts. Memory always answers OK.
* SnpOnce and the read-no-snoop and write-no-snoop requests.
* The pipeline's timing. A transaction at the head of its chain looks up and
  decides in one step. The pipeline model covers the cycles.
* More than one set, more than one way, and the main reset.

Pipeline model
==============

Contents
--------

The model has one set of two ways and three lines that map to it, two home
trackers, one eviction tracker, two agents and the bridge, and a bank queue of
two update writes. The stages are those of *Mackerel home design*, section
"Request pipeline": hazard, read, correct, compare and decide. A request
offered in a cycle takes a free home tracker and enters hazard, after a
released or parked waiter if there is one. In hazard it joins the tail of its
line's chain or, leading its chain, reads the bank unless the queue is full.
The RAM output is the set as it stood in the read cycle. Correct merges the
queued writes over it, and compare finds the hit way, the lowest free way, the
victim from the set's pointer and the candidate after the victim. Decide loads
the tracker, sets the hold and the way record, takes the eviction tracker for
a victim, or gives up. When the request in hazard in the decide cycle is on
the victim line, decide takes the next candidate instead, or gives up with
none. A request that gives up with a waiter behind it hands the line to that
waiter and joins the tail of its chain in the decide cycle, ahead of a new
request joining the line in that cycle. With no waiter it parks until a
tracker writes or frees. The eviction tracker's entry is written in the
decide cycle, so a later request on the victim line waits behind it.

Each cycle one tracker may act: a loaded tracker pushes its filter write into
the queue (which releases its hold and changes the agents' copies with it), and
a tracker whose write is in frees, handing its line and way record to its
successor. The bank writes the queue's head in a cycle without a lookup.

Five pipeline rules are constants of the model:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Effect
   * - ``HEAD_WAITS_FOR_LOOKUP``
     - The queue's head is not written while a lookup of its set is in read
       or correct, so no write leaves the queue between the RAM read and the
       merge.
   * - ``EXCLUDE_WRITTEN_WAYS``
     - A way written by a tracker in the correct cycle of a lookup, after its
       merge, is neither free nor a victim for that lookup.
   * - ``EXCLUDE_DECIDE_WAYS``
     - The ways of the request in decide are neither free nor victims for the
       request in compare behind it.
   * - ``VICTIM_SKIPS_FLIGHT``
     - A way whose line is in hazard, read or correct is not a victim.
   * - ``VICTIM_SKIPS_ENTERING``
     - A way whose line is in hazard in the decide cycle is not a victim.
       Decide takes the candidate after it in pointer order, or gives up.

Checks
------

* The filter is exact for every line without a transaction: the set as the
  next lookup would see it (RAM under the queued writes) lists exactly the
  agents that hold the line, and lists no line that nobody holds.
* No two ways hold one line.
* At decide, the lookup's view of the line equals what the agents hold.
* A free way is not held, and a way is held by one tracker at most.
* A victim's line has no transaction, a request in hazard in the decide
  cycle included.
* Two transactions never hold one line, and the trackers on a line form one
  chain with one head and one tail. A new request counts from the hazard
  stage, where it joins the chain.
* Deadlock: from any state the environment may stop offering requests and let
  the lowest tracker act in every cycle, and this drain must reach an empty
  pipeline, empty queue and free trackers. A drain that cannot finish repeats
  a state, which the stuttering check reports.

Left out
--------

* SECDED errors and the corrected write back, and the filter clear after
  reset.
* Presence is a set of two agents, without the unique bit. Reads are
  ReadShared only, and the bridge's write frees the entry.
* Snoops, data and memory. A tracker's flow is one filter write at a moment
  the environment chooses.
* More than one set or bank, the decide stall on snoop queue room, and the
  release pick's order among several waiters.
* A give-up with a waiter behind it. With two home trackers no request gives
  up while another request waits on its line, so the model never reaches the
  tail join described above.

Findings
========

* With the rules of the specification and of *Mackerel home design*, neither
  model finds an error at the sizes given in `Results`_.
* Each of the five pipeline rules is needed. Without any one of them the
  pipeline model breaks the filter or the victim rule within 16 cycles (cases
  1 to 5 below). The first three are rules of the design that the plan did
  not state.

Results
=======

``make model`` ran every model in 18 to 60 seconds on two threads
(``RUMUR='rumur --threads 2'``), and the whole target in under eight minutes
with the C compiles. Scenarios 2 and 3 were cut to two agent requests, and the
link reset left to scenario 1, after runs with three requests and a link reset
passed 6.8 million states without an end in 600 seconds on two threads.

.. list-table::
   :header-rows: 1
   :widths: 22 44 17 17

   * - Model
     - Size
     - States
     - Result
   * - home_message_1
     - scenario 1, two agents, one line
     - 825,717
     - no error
   * - home_message_2
     - scenario 2, two agents, two lines in a one-way set
     - 337,843
     - no error
   * - home_message_3
     - scenario 3, two agents, two lines in a one-way set
     - 454,917
     - no error
   * - home_pipeline
     - one set of two ways, three lines, two home trackers, one eviction
       tracker, queue of two, four requests
     - 930,940
     - no error

Counterexamples
===============

Each case is short enough for a directed test of the pipeline. Lines A, B and
C map to one set of two ways, and both ways are invalid at the start.

1. Write drained between read and merge (``HEAD_WAITS_FOR_LOOKUP``). A
   ReadShared of A allocates way 0, and its filter write waits in the queue.
   A ReadShared of B reads the set in the cycle before the queue's head is
   written, and the head is written while B is in read. B's merge no longer
   finds the write in the queue, so B sees way 0 invalid, allocates it and
   overwrites A's entry. Expected: the head waits until B has merged, and B
   takes way 1.
2. Way written after the merge (``EXCLUDE_WRITTEN_WAYS``). Ways 0 and 1 hold
   A and C. A bridge write of A hits way 0 and pushes its freeing write in the
   cycle a ReadShared of B merges, so B's merged set still shows A in way 0,
   with no hold and no way record left. B picks way 0 as victim while the
   bridge write still holds A. Expected: B treats way 0 as taken for this
   lookup and picks way 1 or enters the pipeline again.
3. Back-to-back allocations (``EXCLUDE_DECIDE_WAYS``). ReadShared of A and of
   B enter one cycle apart and both miss. When B compares, A is in decide and
   has not yet set its hold on way 0. Expected: B takes way 1.
4. Victim in flight (``VICTIM_SKIPS_FLIGHT``). Both ways are valid with A and
   B. A ReadShared of A is in read while a ReadShared of C compares and picks
   A's way as victim. Expected: C picks B's way, or waits, and A's request
   hits.
5. Victim line entering hazard in the decide cycle
   (``VICTIM_SKIPS_ENTERING``). Way 0 holds A, and a ReadShared of B
   allocates way 1. A ReadShared of C misses, and B's filter write is pushed
   in C's correct cycle, so way 0 is C's only candidate. B frees in C's
   compare cycle, and a ReadShared of A from the other agent takes its
   tracker and enters hazard in C's decide cycle. C takes A's way as victim
   while A's request is in hazard. Expected: with no next candidate C gives
   up and parks, and A's request hits way 0.
