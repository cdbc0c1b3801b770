Mesh flow-control model
=======================

The flow control of the mesh was model-checked in Murphi before the router
RTL was written. The model, ``dv/model_check/fz_mesh_flow.m``, holds a
2 x 2 mesh of routers, the smallest mesh in which packets from different
inputs meet at one output and in which a unicast packet has two minimal
paths. It checks that no flit is lost, duplicated or reordered within a
packet, that credits stay within the buffer depth, and that the mesh never
deadlocks.

What the model holds
--------------------

Every router has the five ports of the RTL (North, East, South, West and
Local) with the four VCs on each input. A VC buffer is a queue of flits, and
a flit is named by its packet and its place in the packet. Each output VC has
a credit counter, a count of credits that are on their way back, and an owner
flag. The controller injects into the West input of router (0,0) and sinks
every response from its West output. The hub of each router injects
responses into its Local input and takes flits from its Local output. A hub
returns each credit after any delay, so a hub that stops taking flits is one
of the cases the model covers.

The rules are the steps of the plan, each one atomic:

* A source sends the next flit of a packet when it holds a credit. A
  multicast head needs credits for the whole packet.
* A credit that is on its way back reaches its counter.
* A wormhole head (unicast adaptive, unicast escape and response VCs) takes
  an output VC that is free and has a credit, and holds it until its tail has
  left. A unicast head takes the adaptive VC of any productive direction that
  is free, and the escape VC of its XY direction only when no productive
  adaptive VC is free. The choice is made again every time the head bids.
  Responses go XY to router (0,0) and out of its West port.
* A multicast head fixes its branches by the XY tree over the rectangle. Each
  branch then takes its output VC when the VC is free and has room for the
  whole packet, holds it until the tail, and sends flits as they arrive. A
  buffer slot is freed, and its credit returned, when every branch has sent
  its flit.
* When every packet has arrived everywhere it is addressed, every buffer is
  empty and every credit is back, the model starts again from its start
  state. A state with no rule to fire is therefore a deadlock, and a lost or
  stranded flit shows up as one.

A flit that arrives where the model does not expect it is an error: a flit
into a full buffer, a body flit without a head, a head inside another packet
on the same VC, a flit on a VC of another class, a flit delivered where its
packet is not addressed or out of its order, and a credit that would take a
counter above the depth.

.. list-table:: Properties
   :header-rows: 1

   * - Property
     - How it is checked
   * - no flit lost
     - a lost flit leaves its packet incomplete, so no rule can fire (deadlock)
   * - no flit duplicated or reordered within a packet
     - every delivery must carry the next place in its packet
   * - packets not interleaved on a VC
     - error on receipt of a head inside an open packet
   * - credits within depth
     - invariants on every counter, and credits plus flits in flight plus
       flits buffered equal the depth on every mesh link
   * - no deadlock
     - the checker's deadlock search (a state without a successor)

Scenarios
---------

The untimed model shares nothing between VCs: the physical link, the
one-flit-per-cycle limits and the allocators are taken as fair
interleavings. One run therefore holds three scenarios, each one traffic
class, as separate start states.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Packets
     - What meets
   * - unicast
     - three from the controller to router (1,1), of 2, 2 and 1 flits
     - the adaptive VCs toward East and North fill, so a head takes the
       escape VC and may return to the adaptive VC at the next router
   * - multicast
     - two of 2 flits from the controller, over the whole mesh and over the
       East column
     - both trees share the root and the East link, and the whole-packet
       room check meets a partly full buffer
   * - response
     - three from the hubs of routers (1,1), (1,0) and (0,1), of 2, 1 and
       2 flits
     - the three meet at router (0,0) on their way to the controller

Each scenario must also reach the case it was built for. These are cover
properties, and a cover that is never hit fails the run:

* a unicast head takes the escape VC,
* an escape packet returns to the adaptive VC at the next router,
* a multicast head waits at a router with some credits but not room for its
  whole packet,
* two branches of one multicast packet are at different flits,
* two response heads bid for one output.

What the model leaves out
-------------------------

* Time. Pipeline stages, the 5-cycle credit loop and the 3-cycle hop are not
  modelled, and neither is the one flit per cycle per input port and per
  output. Throughput is measured by the router testbench instead.
* Depths and lengths are scaled: 2 flits for the unicast and response VCs,
  3 for the multicast VC, and packets of 1 or 2 flits.
* Late credits on the links between routers are modelled in the response
  scenario only. In the unicast and multicast scenarios a credit on a mesh
  link reaches its counter in the same step as the read that frees the slot,
  and in the multicast scenario so does a credit on the controller's link.
  The hubs return their credits late in every scenario.
* Payload, tile types and the hub's replication to its nodes. A hub is a sink
  that returns each credit after any delay.
* Reset, and unicast or multicast packets that enter at a Local port.
* A multicast scenario of three packets, and the three scenarios with late
  credits on every link, did not finish within five minutes, so the model
  was cut down to the sizes above.

Result
------

The figures below are from one run of ``make model``'s commands on a machine
shared with other jobs (load average near 30 on 8 cores), so the time is an
upper bound. Every cover was hit.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - all three scenarios
     - 702,889
     - 4,318,281
     - 256 s
     - No error found

The first complete run stopped in the restart rule, which flagged a
multicast slot that still held a flit all of whose branches had delivered
it. That was a fault of the model, not of the flow control, and the rule now
waits for empty buffers instead. No counterexample against the flow control
was found, so no directed test replays one.

To show that the model can fail, two deliberate faults were planted, each in
a copy of the model run on one scenario. Both were caught.

.. list-table:: Deliberate model faults
   :header-rows: 1

   * - Fault
     - Scenario
     - Result
   * - a wormhole head does not mark its output VC owned
     - unicast
     - error ``packets interleaved on one VC`` after 2,895 states
   * - a multicast slot is freed when any branch, not every branch, has
       sent it
     - multicast
     - error in the branch read (a branch behind the freed slot) after 83
       states

The cases the model was built around each have a directed router test: ``router_escape``
fills both adaptive VCs of router (0,0) and checks that the third packet
leaves on the escape VC and returns to the adaptive VC at the next router,
and ``router_mcast_stall`` holds one hub of a multicast tree while packets
over two rectangles follow each other.

Decisions
---------

Writing the model forced these rules, which the router RTL follows.

* The adaptive or escape choice of a unicast head is made again in every
  cycle in which the head bids, from the credit and owner state of that
  cycle. Duato's condition needs the escape VC to stay within reach of every
  waiting head, so a head must not keep a choice made once.
* A multicast branch holds its output VC from head to tail, as a wormhole VC
  does. Room for the whole packet guarantees that the branch never waits for
  a credit, but not that no other packet enters the same downstream buffer
  in between.
* A multicast buffer slot is freed only when every branch has sent its flit,
  and a branch that has sent the tail waits until the tail has been freed
  before it starts the next packet. The branches of one packet therefore
  never work on two packets at once, and the front slot always holds the
  packet whose branches are recorded.
* A packet keeps its VC class, and a unicast packet is delivered to its hub
  on the VC it arrived on (adaptive or escape).
* The tree branches East or West only while the packet travels along X (it
  entered from the West, East or Local port), and North or South into every
  column of the rectangle that it passes. A packet travelling along Y only
  goes on in its direction. The Local branch is taken where the router's
  tiles overlap the rectangle.

Running the model
-----------------

``make model`` generates the verifier with rumur (Debian package ``rumur``),
compiles it with ``-O2 -mcx16``, runs it with a limit of five minutes and
fails on any error, missed cover or time-out. It is not part of CI. The run
passes when the verifier ends with ``No error found``. Idle fields (the slots
of an empty buffer, the packet of a VC that is not receiving and the route of
an idle VC) are left undefined, which keeps the state space small.
