..
   =============================================================================
   test_plan.rst : tests, what they cover and what is planned
   =============================================================================

##################
Gravina-BDT tests
##################

1. Approach
===========

Expected values come from models written from the interface specification,
never from the design. The unit testbenches of the hardest units carry their own
model of the unit's rules. The top-level harness links one transaction-level C++
model of the whole block, steps it per event, compares every decision at the
clock it is due and every decision record, and stops at the first mismatch. All
tests start from random initial state (``+verilator+rand+reset+2``), run on fixed
seeds with assertions on, and end with a cycle watchdog.

``make test`` runs every test below that exists. ``make test T=<name>`` runs one.

2. Unit tests
=============

The unit tests are listed below.

===========  ===================================================================
Test         Content
===========  ===================================================================
ram          RAM wrappers against an array model: latency, hold, collisions
delay        Delay line at depths 0, 1 and 5
link_align   Marker rules, frame assembly, CRC, attribution rules 1 to 3c,
             read at T+25, lane flags and counter pulses. Skews 0 to 24, early
             and late frames, CRC errors, wrong tags and lane fields, the
             duplicate-tag case, truncated bursts, a babbling lane, close
             markers, run enable changes, gaps in valid, reset under traffic,
             thousands of back-to-back events.
sort         gv_unpack and gv_sort: ties, all absent, all valid, one type
             empty, bad lanes, back-to-back and every-clock events, reset
feat         gv_feat: every entry of every level copy in its hold window, sum
             saturation, both builds, delta-phi and delta-eta helpers across the
             wrap
tree         gv_tree_lane with gv_model_bank against an independent tree
             evaluator: every depth, all-invalid features, thresholds at and
             around the key, both banks, full occupancy, host writes under reads
score        Carry-save score sums, saturation at both ends, class splits,
             single-class build
menu         Cut ops, invalid-feature cuts, empty masks, AND and OR, both banks
final        Prescales (P 0 and 1, run start and bank change in mid-sequence),
             vetoes, accept mask, LATENCY 57, 100 and 255, reset under traffic.
             Trigger rules against the testbench's own window model: random
             settings at full occupancy with most events candidates, W = 1,
             W = 256, N = 0, N >= W, all four rules at once, the first W - N
             events of a run, new settings between runs, disabled rules with
             refused values, reset in mid-window.
csr          APB behaviour, every register's reset value and access, every
             refusal, run constants, counters, table window wait states
readout      Record FIFO and DAQ stream against the testbench's own record
             model: tready always high, random at 8, 20, 50 and 80%, long
             stalls, tready low for 4000 events (overflow and drop count),
             busy hysteresis under changing DAQ_WATER (LOW above HIGH, HIGH 0
             and above 32), CNT_CLR meeting a drop, the full FIFO meeting a
             beat-2 handshake, reset in mid-record, a record at the first edge
             after reset, the T+59 bound and the AXI4-Stream rules at every edge
swap         gv_csr, gv_link_align and gv_model_bank against a model of the
             swap rules: every refusal code, arms for the newest tag, the newest
             plus one and across the tag wrap, arms completing at the marker
             edges of X-1, X and X+1, a corrupt tag while armed, commit, DONE,
             DRAIN to the last old-bank decision at LATENCY 57 and 255, window
             accesses at the drain edges, cancels, a cancel or a run disable
             at the commit edge, resets while armed and draining, STATUS bits,
             and random traffic with corrupt tags and close markers
===========  ===================================================================

3. Top-level tests
==================

The top-level tests are listed in ``dv/top/tests.txt``. The 200,000-event run is
in ``dv/top/tests_full.txt`` and runs with ``make test-full``.

4. Planned tests
================

The tests below belong to parts that are not built yet, except the first, which
waits for the swap rules in the reference model. Each is written when its part
is built.

* Swap at the top level, with every score and decision checked against the
  reference model. Arm under traffic with every event before the tag on the old
  bank and every event from it on the new one. The arm completing on the marker
  edge of tags X-1, X and X+1. A swap armed for an event already in the
  pipeline. One corrupt tag before the armed tag (it moves only its own event).
  The run disabled with a swap armed, then the other bank loaded and selected.
  Table reads and writes during the arm and the drain (refused). Prescale
  counters cleared at the first event of the new bank.
* Pairwise features. Mass accuracy against NumPy float64 over random pairs, both
  extreme pairs, and delta-phi across the wrap, and fixed-point accept agreement
  against onnxruntime on at least 99.8% of events.
* Trigger rules and readout at the top level. Rules enabled under traffic in
  the harness, and the records read from the DAQ stream instead of the record
  inside the top level.
* Rate counters with a boundary on a fire edge, and the spy freeze at full
  occupancy with LATENCY 57 and 255.
