..
   ============================================================================
   formal.rst
   Formal proofs of generator allocation and pulse banks
   ============================================================================

#############
Formal Proofs
#############

.. sectnum::

********
Approach
********

The allocation of generators and pulse banks is proved with SymbiYosys for
kcf_alloc and for kcf_cpg. These are the invariants that simulation reaches
least easily: a generator that is never owned twice, a peak that is never lost
or duplicated, a secondary start that never takes the reserve of free
generators, and a pulse bank that is never rewritten under a pulse that still
reads it.

Every property is written once, in a checker module that sees only the ports
of its unit (``kcf_alloc_props_fv``) or the start, busy and memory port
signals of one generator (``kcf_cpg_gen_props_fv``). Bind files attach the
checkers to every instance, so the same concurrent assertions run in the
Verilator testbench and in the proofs. Each property is a single clocked
expression with ``disable iff (!rst_n)``, because the Yosys front end accepts
no implication or sequence. Temporal facts are carried by small counters in
the checkers, for example the number of enables since the last request of
each generator.

A harness per unit (``kcf_alloc_fv``, ``kcf_cpg_fv``) instantiates the unit,
drives every input freely and states the environment as assumptions. In the
proofs the reset is asserted in the first cycle and is free afterwards, so a
reset in mid-operation is part of every proof. The enable is free in every
cycle, which covers every stall pattern as well. The cover runs restrict both
inputs, as described under Cover points.

The proofs are unbounded. SymbiYosys runs k-induction at depth 3, with
bitwuzla for kcf_alloc and yices for kcf_cpg.
The unit counters run for up to 305 enables, so the harness adds lemmas that
tie the unit's pipeline registers, busy counters, hold slots and the two
distances of m_last and m_start to the checker's counters. The lemmas are proved together with the properties, and a
proof passes only when every assertion of both kinds holds.

**********
Properties
**********

kcf_alloc
=========

The properties of kcf_alloc are listed in the table below. In it B is the busy
length and H the hold length of the build (B = 129 and H = 179 in the large
build, B = 255 and H = 305 in the small build), and a request is counted on
the enable that takes it from the port. The checker classes every eligible
peak as primary or secondary with its own copy of m_last, kept from the peak
ports, the guarded bit and the window's guard G.

=====================  ====================================================================
Assertion              Statement
=====================  ====================================================================
a_req_index            A request names an existing generator.
a_req_free             A request names a generator that had no request in the last B
                       enables.
a_req_lowest           No lower-numbered generator was free when the request was made.
a_drop_all_busy        A peak is dropped only when every generator is busy.
a_drop_accepted        A dropped peak is also counted as accepted.
a_req_accepted         A request is present exactly when a peak was accepted and not
                       dropped.
a_req_source           A request carries an eligible peak of the beat that arrived
                       4 enables earlier, with that peak's window, position, bank,
                       threshold and detection samples unchanged.
a_peak_count           Merged plus accepted peaks equal the eligible peaks of that beat.
a_evt_window           The event carries the window of that beat.
a_start_spacing        A request lies more than 4 positions after the previous request.
a_secondary_spare      A request for a secondary peak is made only while more than 3
                       generators are free.
a_drop_primary         A beat with a dropped peak holds an eligible primary peak.
a_first_primary        In the first iteration every request carries a primary peak.
a_first_unguarded      In the first iteration no request carries a guarded peak.
a_window_bank          The bank of the window at the input is reported busy.
a_hold_before_req      The bank of a request was reported busy in every cycle between
                       the enable that took its peak in and the request.
a_hold_kept            A requested bank stays reported busy until H enables after the
                       assignment, whatever the later requests of its generator.
a_hold_released        A bank is reported busy only while a hold, a request in flight or
                       the window of a beat ahead of the assignment uses it.
=====================  ====================================================================

kcf_cpg
=======

The properties of each generator in kcf_cpg are listed in the table below.

=====================  ====================================================================
Assertion              Statement
=====================  ====================================================================
a_start_idle           A start never reaches a busy generator.
a_busy_window          A generator is busy from its start for exactly B - 1 further
                       enables, and never otherwise.
a_read_pulse           A pulse memory is read only on a start or during a pulse.
a_read_bank            Every read of a pulse is on the bank given with its start.
a_write_read           A write and a read never meet on one memory port.
=====================  ====================================================================

Invariants
==========

The allocation invariants map onto the assertions as the table below shows.

============================  =====================================================
Invariant                     Assertions
============================  =====================================================
Exclusive ownership           a_req_index, a_req_free, a_start_idle
Lowest-free choice            a_req_lowest, a_drop_all_busy, a_drop_accepted
Nothing lost or duplicated    a_req_accepted, a_req_source, a_peak_count,
                              a_evt_window
Merging and acceptance        a_peak_count, a_start_spacing, a_secondary_spare,
                              a_drop_primary, a_first_primary, a_first_unguarded
Bank hold                     a_window_bank, a_hold_before_req, a_hold_kept,
                              a_read_bank, a_read_pulse, a_write_read
Progress within a bound       a_drop_all_busy, a_hold_released, a_busy_window
============================  =====================================================

A generator is free again for the first assignment B enables after its last
one, because a_req_free forbids any earlier request and a_drop_all_busy
forbids a drop once it counts as free. In kcf_cpg a_busy_window bounds the
pulse at both ends.

At most one peak of a beat is accepted, because the event carries one accepted
bit and a_peak_count counts every eligible peak as accepted or merged. Two
requests are never closer than the start guard, so a peak within 4 positions
after a start is never started. a_first_primary and a_first_unguarded hold only
where ITERATION = 0 and are left out of the other proofs.

***********
Environment
***********

The assumptions of the kcf_alloc harness are listed in the table below. They
restate the output rules of kcf_detect, which asserts each of them.

======================================================  ====================
Assumption                                              Source
======================================================  ====================
A valid peak carries the window parity of its beat      kcf_detect
Two valid peaks of a beat are in increasing position    kcf_detect
A position lies below 2 L                               kcf_detect
An enabled window with a valid bank has a guard of      register range
4 to 64
======================================================  ====================

The assumptions of the kcf_cpg harness are listed in the table below. The
start arrives from a register that moves on the enable, like the last stage
of kcf_excess.

======================================================  ======================
Assumption                                              Source
======================================================  ======================
A start names an existing generator, and lane 0 in the  kcf_alloc, kcf_detect
small build
A start reaches a generator no earlier than B enables   a_req_free and the
after its previous start                                fixed correction
                                                        latency
A write targets neither the bank of a running pulse,    bank holds of
nor the bank of the start on the port, nor the bank     kcf_alloc
of the start one register before it
======================================================  ======================

The write assumption follows from the hold rule. A reservation holds its bank
from the assignment, which is 42 enables ahead of the start, until 9 enables
after the last read of the pulse, and kcf_synth writes only a bank that no
reservation holds.

*******
Results
*******

The runs of ``make formal`` are listed in the table below, with their run
times on a shared machine. Every proof uses the configuration of its build and
holds for traces of any length. A cover run is listed as reached when every one
of its cover points was reached. The kcf_alloc runs are made for the first
iteration (ITERATION = 0) and for the second (ITERATION = 1), which stands for
every later one because the rules differ only between the first iteration and
the rest.

=======================  ==============================  =========  ==================  =======  ======
Run                      Configuration                   ITERATION  Mode                Result   Time
=======================  ==============================  =========  ==================  =======  ======
kcf_alloc.large          8 generators, B = 129, H = 179  0          induction, depth 3  proved   52 s
kcf_alloc.small          6 generators, B = 255, H = 305  0          induction, depth 3  proved   32 s
kcf_alloc.large_second   8 generators, B = 129, H = 179  1          induction, depth 3  proved   43 s
kcf_alloc.small_second   6 generators, B = 255, H = 305  1          induction, depth 3  proved   33 s
kcf_cpg.large            8 generators, B = 129           none       induction, depth 3  proved   7 s
kcf_cpg.small            6 generators, B = 255           none       induction, depth 3  proved   5 s
kcf_alloc.cover          3 generators, B = 51, H = 101   0          cover, depth 58     reached  40 s
kcf_alloc.cover_second   4 generators, B = 51, H = 101   1          cover, depth 16     reached  7 s
kcf_cpg.cover_large      2 generators, B = 129           none       cover, depth 134    reached  12 s
kcf_cpg.cover_small      2 generators, B = 255           none       cover, depth 260    reached  52 s
=======================  ==============================  =========  ==================  =======  ======

The whole target, with the Verilator and slang checks of the property
modules, took 82 s with four jobs in parallel on a loaded machine (load
average near 12 on 8 cores). Every run passed. Each run has a limit of 600 s,
and a run that reaches it fails.

************
Cover points
************

Cover points show that the assumptions leave the interesting cases reachable,
so that no property holds vacuously. They run at reduced sizes to keep the
search short. The kcf_alloc covers use a pulse of 50 beats (B = 51, H = 101),
the smallest pulse for which a hold spans at most two reservations. The run
kcf_alloc.cover uses 3 generators in the first iteration and holds the reuse
and drop points, which need a trace longer than one busy period. The run
kcf_alloc.cover_second uses 4 generators in the second iteration, the fewest
that leave more than 3 free for a secondary start, and holds the secondary
points. The kcf_cpg covers use 2 generators with the full pulse length
of each build, because the generator addresses need it.

After the first cycle the cover runs assume that the reset stays released
and the enable stays high. With both inputs free, the searches for the longest
traces took several minutes and came close to their limits on a loaded machine.
An added assumption can only remove traces, so every cover point that is
reached is still reachable in the free environment of the proofs. The two
assumptions are compiled only when the cover tasks set KCF_COVER_STEADY, and
the proofs never see them.

The cover points are listed in the table below with the step of the trace
that reaches each of them.

=====================  =======================================================  ======
Cover point            Event                                                    Step
=====================  =======================================================  ======
c_request              A request on an enable                                   55
c_merge_beside_start   A merged peak in the beat of a start                     55
c_merge_two            Both peaks of a beat merged                              55
c_drop                 A dropped peak                                           55
c_both_banks_held      Holds open on both banks                                 55
c_reuse_first_free     A generator reassigned on its first free enable          57
c_reuse_bank_held      A generator reassigned to the other bank while its old   57
                       hold is open
c_request              A request on an enable (kcf_alloc.cover_second)          6
c_secondary_start      A request for a secondary peak                           6
c_merge_beside_start   A merged peak in the beat of a start                     6
                       (kcf_alloc.cover_second)
c_primary_merged       A primary peak merged within 4 positions after a start   7
c_start                A start on an enable                                     132
c_restart_at_end       A start on the enable after the last beat of a pulse     132
c_write_beside_pulse   A write while a pulse runs                               132
c_all_busy             Every generator busy                                     132
=====================  =======================================================  ======

The kcf_alloc.cover search skips the first 55 steps and the kcf_cpg searches
the first 132 (large) and 258 (small), because showing that a point is not
reachable in fewer steps is far slower than reaching it. The
kcf_alloc.cover_second search runs from the first step to a depth of 16. The
small build reaches the kcf_cpg points at step 258. Their run times are given
under Results.

**********
Simulation
**********

The four property files (``kcf_alloc_props_fv.sv``, ``kcf_alloc_bind.sv``,
``kcf_cpg_gen_props_fv.sv`` and ``kcf_cpg_bind.sv``) compile into the
top-level Verilator testbench after the design files, where the kcf_alloc
checker takes the ITERATION of each instance. ``make test`` builds the
testbenches of both builds with the checkers bound, so every top-level test
of both builds runs with them. A property that fires stops the simulation and
fails the test.

***********
Limitations
***********

The following is not proved here:

* that a peak the rules accept is not merged instead, that is a primary peak
  more than 4 positions after the last start or a secondary peak of a later
  iteration while more than 3 generators are free, which the reference model
  checks in simulation,
* the values of the pulse sums, the products and the rounding in kcf_cpg,
  which the reference model checks in simulation,
* the fixed latency of kcf_excess that turns a request into a start, which
  kcf_iteration asserts in simulation,
* that kcf_synth writes only a bank that no reservation holds, which the
  kcf_cpg proof assumes.

The lemmas refer to internal registers of kcf_alloc and kcf_cpg_gen by name,
so they must follow any change to those registers. A lemma that no longer
holds makes the induction fail, and the run then reports a failure rather
than a pass.
