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

The unit tests are listed below. The register benches (csr, rate, spy and
swap) share one APB master and bus checker, ``dv/unit/common/tb_apb_driver.sv``,
the register block with their common port list, ``tb_csr_dut.sv``, and their
random source, ``tb_rng_pkg.sv``. Each bench keeps its own model and checks.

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
             wrap. Mass codes within 2^-7 of m2 computed in the testbench, and
             zero exactly when m2 is zero.
pair         gv_pair against a bit-exact Python implementation of the interface
             specification (section 7.6), every pair and entry: delta-phi across
             the wrap in both orders and half a turn apart, delta-eta at both
             extremes, pT 0, pT 9 at delta-phi 1 LSB, pT 65535 at delta-eta
             4095 LSB and delta-phi pi, collinear pairs, invalid objects, random
             events, reset with an event in flight. The codes of 50,000 random
             pairs are then compared with NumPy float64 (``make mass`` runs the
             same check over more than a million pairs).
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
             refusal, run constants, counters, table window wait states, the
             one wait state of every SWAP_CTRL write (refused or not) and none
             for SWAP_CTRL reads and misaligned writes
readout      Record FIFO and DAQ stream against the testbench's own record
             model: tready always high, random at 8, 20, 50 and 80%, long
             stalls, tready low for 4000 events (overflow and drop count),
             busy hysteresis under changing DAQ_WATER (LOW above HIGH, HIGH 0
             and above 32), CNT_CLR meeting a drop, the full FIFO meeting a
             beat-2 handshake, reset in mid-record, a record at the first edge
             after reset, the T+59 bound and the AXI4-Stream rules at every edge
swap         gv_csr, gv_link_align and gv_model_bank against a model of the
             swap rules: every refusal code, arms for the newest tag, the newest
             plus one and across the tag wrap, an arm for X with a marker of
             tag X-1, X or X+1 at its setup, wait-state and completing edges
             and with the first marker of the run at each edge (refusal code
             and the bank of each event against literal values from the
             specification), a cancel with a marker at each of its edges, the
             one wait state of SWAP_CTRL writes, a corrupt tag while armed,
             commit, DONE,
             DRAIN to the last old-bank decision at LATENCY 57 and 255, window
             accesses at the drain edges, cancels, a cancel or a run disable
             at the commit edge, resets while armed and draining, STATUS bits,
             and random traffic with corrupt tags and close markers
===========  ===================================================================

3. Top-level tests
==================

The top-level tests are listed in ``dv/top/tests.txt``. The 200,000-event run is
in ``dv/top/tests_full.txt`` and runs with ``make test-full``. The tests whose
names end in ``_pair`` use ensembles in which about half of the nodes and feature
cuts read the pairwise entries 56 to 127, with thresholds drawn near the
delta-eta, delta-phi and mass codes of the generated pairs.

3.1 Float64 agreement
---------------------

The agreement test compares the accept bit seen at the decision port with a
float64 evaluation of the same ensemble. The default build's testbench runs each
ensemble with ``+dump=FILE``, which writes every event's object words and its
port accept. The agreement script writes the ensemble as an ONNX graph with the
ai.onnx.ml TreeEnsemble operator of opset 5, whose splits, leaves and output are
double, and checks before each run that a split and a leaf 2\ :sup:`-40` away
from 1 survive. NumPy computes the float features from the objects (pT in LSB,
eta in eta units, phi and delta-phi in radians, mass squared in pT LSB squared),
onnxruntime evaluates the trees, and the menu, prescales, veto and accept masks
are applied in float. Each disagreement is printed with its nearest threshold
margin, the smallest relative distance between a feature and a node threshold
on the float path or on the key path, or between a feature or score and a cut.

Every key except the mass code is an exact multiple of its LSB, so a key
threshold t becomes the float threshold t - 1/2 LSB. A mass code threshold T
becomes the value at which exact rounding of the mass squared moves from code
T - 1 to T. Disagreements therefore come from the mass code's fixed-point error
alone.

The ensembles are five random recipes across depths 1 to 6 and the three class
splits, two recipes that use the pairwise entries, and one ensemble fitted by a
NumPy gradient-boosting script (64 trees of depth 5, logistic loss) on synthetic
events with a heavy resonance decaying to two jets or two leptons over QCD-like
jets. The fitted ensemble is run on events that the fit did not use, passed to
the testbench with ``+objects=FILE``. ``make test`` runs 5,100 events and
``make agreement`` 110,500. Both fail below 99.8% or on any missing input.

Every top-level test runs a trigger rule checker on the decision port. It follows
the rule registers, LATENCY and RUN_EN through the host writes that completed
without an error, and at every accept counts the accepts among the last W events
of each enabled rule, with the events before the run counted as accepted. More
than N fails the test. The swap tests check the bank of every event against the
use case (old bank before the armed tag, new bank from it) as well as against the
model, and the two ensembles of a swap test must give different scores on at
least 90% of the events.

The swap and trigger rule tests are listed below.

================  ==============================================================
Test              Content
================  ==============================================================
swap_57           Four swaps back to back under full occupancy at LATENCY 57,
                  arms refused while armed and draining, a table read at the
                  last drain edge and a table write after it
swap_255          The same at LATENCY 255
swap_min          The same in the minimum build
swap_marker       Arms for events in the pipeline, at newest + 0x7FFF and
                  newest + 0x8000, and completing at the marker edge of X (for
                  X, refused), X - 1 (for X) and X (for X + 1)
swap_wrap         Newest 0xFFF0 armed for 0x0005, with no event between the arm
                  and the tag and with traffic through the wrap, and newest + 1
                  after an idle gap
swap_corrupt      One tag in the new half before the armed tag and one in the
                  old half between the armed tag and the next
swap_disable      The run disabled while armed, a new run from tag 0 on the
                  other bank, and a run disable completing at the commit edge
swap_table        Back-to-back table reads and writes while armed and draining,
                  the last drain edge refused and the edge after it served
swap_cancel       NO_MARKER, NOT_ARMED, BAD_CMD, a write with neither bit, an
                  arm at the first marker of a run, and a cancel before the
                  tag, at the marker edge of the armed tag and at the commit edge
swap_reset        Reset while armed and while draining, then a table read at
                  the first edge after reset and a new run
rules_random      Four runs with random rule settings at full occupancy, every
                  event a candidate
rules_w1          W = 1 with N = 0 and N = 1
rules_w256        W = 256 with N = 10 and N = 200
rules_n0          N = 0
rules_n_ge_w      N = W and N > W, up to N = 511
rules_all4        All four rules at once, LATENCY 200
rules_reset       Reset in mid-window, then a new run
rules_min         Random rule settings in the minimum build
================  ==============================================================

Every decision record is taken from the DAQ stream by a sink in the harness and
compared in order with the model, with the handshake rules, ``o_daq_busy``,
DAQ_STATUS and DAQ_DROPS. The sink's ready follows one of the modes below,
chosen with ``+daq=``.

======  ====================================================================
Mode    Ready
======  ====================================================================
always  High on every clock. No record may be dropped.
random  High on half of the clocks at random
stall   Mostly high, with stalls of 40 to 600 clocks
block   Low for 16,000 to 26,000 clocks at a time, so the FIFO stays full
        and drops records for thousands of events
======  ====================================================================

The rate tests put every boundary of a period on the edge of a raw fire, write
BOUNDARY at a boundary edge, use periods of 1 and 0 and periods shorter than the
64 RATE reads, and read SNAP_SEQ before and after the RATE registers under
traffic. The spy tests read every word of every entry frozen at full occupancy
with LATENCY 57 and 255, freeze at a marker edge and one edge before it, freeze
before 512 events were captured, release at a marker edge and refill, reset
while freezing and while frozen, and check every refusal. The minimum build
runs the rate counters (``rate_min``) and the refusals of the spy window and
SPY_CTRL without the spy buffer (``spy_min``).

4. Not covered
==============

Every part of the block is built and has unit and top-level tests. The checks
below are not run by any target.

* The full-store rule of the alignment (interface section 5.1). With markers at
  least 8 clocks apart a lane never holds four frames, so legal traffic cannot
  reach it.
* Line, branch and cover-point coverage, and formal proofs. The coverage and
  formal targets do not exist yet.
* Simulation of the synthesized netlist, and layout.
