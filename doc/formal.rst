=======================================
Phoebe-SNN neuron engine: formal proofs
=======================================

.. sectnum::

Proofs
======

Two units are proved with SymbiYosys at the reduced size of ``PB_SMALL``
(two banks, 32 neurons, 16 axons, 256 synapses). Each proof is an unbounded
k-induction proof (``mode prove``, induction depth 4) with the bitwuzla
solver, and each property is also written as concurrent SVA in the unit's
bound checker, where it runs in every top-level simulation. ``make formal``
runs both.

.. list-table::
   :header-rows: 1
   :widths: 16 54 14 16

   * - Proof
     - Properties
     - Harness
     - Run time
   * - router
     - A tracked contribution enters exactly one bank queue, the one its
       neuron selects, and reaches that bank's head after every older entry
       of the bank. Every head entry belongs to the bank that shows it.
       Occupancy, free count, pointers and the visible window match a
       reference queue model, so nothing is lost or duplicated.
     - ``router_harness``
     - about 30 s
   * - step
     - No phase starts while the in-flight counter of epoch (N-1) mod 2 is
       non-zero or an event of that epoch is being accepted, so no slot is
       read before its contributions have drained. The counters match an
       input model and never underflow. ``step_done`` rises only after every
       lane and the egress have finished. Once a request is acted on with
       the counters at zero and lanes and egress answering within their
       bounds, ``step_done`` rises within a fixed number of cycles.
     - ``step_harness``
     - about 35 s

The inputs are constrained only by their interface contracts (valid never
depending on ready, a bank popping no more than is valid, retirements never
exceeding what was added).

Not proved
==========

The accumulation proof of the requirements, that every dispatched weight
lands exactly once in slot (t + d) mod 16 and that the dispatched and
accumulated sums agree without saturation, over the router and two ring
banks, is not closed. These properties are checked in simulation only: the
ring bank checker keeps a shadow copy of every macro and compares every write,
Clear word and ring read against it, and the top-level scoreboard compares
the ring and the neuron states with the reference model.
