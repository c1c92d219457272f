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

``make test`` runs every unit test, every top-level test except the two
200,000-event runs, and the agreement test. ``make test T=<name>`` runs one.

The runner (``dv/run_tests.py``) builds each testbench once and makes its runs
ready when the build is done. Every build and run takes one job slot from the
make jobserver, so at most N builds and runs are active under ``make -jN``. A
build compiles with two jobs for a unit testbench and four for the top-level
harness. A build does not wait for several slots, because slots held while
waiting for more stay idle. Of the ready builds and runs, the one whose expected
time, added to that of the longest chain of runs waiting for it, is largest
starts first. The expected times are read from ``dv/times.json``, which
``--write-times`` rewrites from the measured times of a run. Coverage runs use
the plain figures until the table holds coverage figures, and a build or run
that is not in the table starts ahead of the others.

Job slots bound the cores but not the memory. Every top-level harness build and
every elaboration of ``make elab`` therefore reserves its expected peak in a
memory ledger (``dv/jobslots.py``) before it starts, and waits while the
reservations of running processes would pass 70 % of physical memory. The
runners of the mutant copies use the same ledger, which ``make ci`` names in
``GV_MEMORY_LEDGER``. A build whose figure alone passes the limit starts when no
other reservation is held. The figures are those of ``TOP_BUILD_GB`` in the
runner and ``ELAB_GB_<build>`` in the Makefile, about a quarter above the
summed peak of each process tree as measured (5.6 GB for the coverage harness
of the 12-lane input, 6.9 GB for its -O2 harness). The largest process of the
default coverage harness build, Verilator itself, took 2.66 GB at -O1 as at
-O2, so the figures do not change with the compile level.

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
ram_asap7    The same check on the ASAP7 mapping, on the array shapes of the
             design (tree levels 3 to 5, leaf rows, both spy input arrays on
             four address copies, spy records, readout FIFO) and four other
             shapes, and the macro plan of each and the columns on each
             address copy of the spy input arrays
delay        Delay line at depths 0, 1 and 5
link_align   Marker rules, frame assembly, CRC, attribution rules 1 to 3c,
             read at T+25, lane flags and counter pulses on all twelve lanes.
             Skews 0 to 24, early and late frames, CRC errors, wrong tags and
             lane fields, a lane field that names another lane on object and
             track lanes, trailers laid out as in release 1.1 (lane field 2n),
             the duplicate-tag case, truncated bursts, a babbling lane, close
             markers, run enable changes, gaps in valid, reset under traffic,
             thousands of back-to-back events, and TRACK_EN = 0.
sort         gv_unpack and gv_sort: ties, all absent, all valid, one type
             empty, bad lanes, back-to-back and every-clock events, reset
feat         gv_feat: every entry of every level copy in its hold window, sum
             saturation, both builds, delta-phi and delta-eta helpers across the
             wrap. Mass codes within 2^-7 of m2 computed in the testbench, and
             zero exactly when m2 is zero. The track entries and the vertex
             summary entering copy 0 at 34 and every level copy, entries 142
             and 143 invalid, and TRACK_EN = 0.
vertex       gv_vertex against a reference written in the testbench from the
             interface specification (section 7.8), and against the generated
             vertex in the directed cases: a single usable track, every track
             in bin 0, 1, 32, 62 and 63, ten tracks of weight 100 in one bin
             and one of weight 5 two bins below, two windows with equal peaks,
             no usable track, weights at the clip, a track at exactly the
             association window and one code outside it, tracks failing each
             selection rule (present, type, lane not good, stubs, chi2), every
             eta region, and events alternating between banks with different
             parameters. Random events with a hard-scatter vertex among pileup
             tracks, every stage at full occupancy, reset with events in
             flight.
pair         gv_pair against a bit-exact Python implementation of the interface
             specification (section 7.6), every pair and entry: delta-phi across
             the wrap in both orders and half a turn apart, delta-eta at both
             extremes, pT 0, pT 9 at delta-phi 1 LSB, pT 65535 at delta-eta
             4095 LSB and delta-phi pi, collinear pairs, invalid objects, random
             events, reset with an event in flight. The codes of 50,000 random
             pairs are then compared with NumPy float64 (``make mass`` runs the
             same check over more than a million pairs).
tree         gv_tree_lane with gv_model_bank against an independent tree
             evaluator that applies the node rule of the specification bit
             for bit: every depth, axis-only, oblique-only and mixed trees,
             weights of -128, 0, 1 and 127, thresholds around the sum, at the
             sum's limits and at the always-left and always-right values,
             invalid used and unused features, all-invalid and extreme keys,
             both banks, full occupancy, host writes under reads. Every root,
             pair and leaf row read is checked at its clock and address, and
             every lane result 20 clocks after the tree start. Single words of
             the nodes of a sibling pair are rewritten in random order on
             every level, the pair's words are read back after each write,
             and the bank then runs events.
score        Carry-save score sums, saturation at both ends, class splits,
             single-class build
menu         Cut ops, invalid-feature cuts, empty masks, AND and OR, both
             banks, cuts on the track entries 128 to 143 and on indices 144 to
             255
final        Prescales (P 0 and 1, run start and bank change in mid-sequence),
             vetoes, accept mask, LATENCY 58, 100 and 255, reset under traffic.
             Trigger rules against the testbench's own window model: random
             settings at full occupancy with most events candidates, W = 1,
             W = 256, N = 0, N >= W, all four rules at once, the first W - N
             events of a run, new settings between runs, disabled rules with
             refused values, reset in mid-window.
csr          APB behaviour, every register's reset value and access, every
             refusal, run constants, a LATENCY write of 57 refused, counters,
             table window wait states and word addresses from 0x10000 to
             0x7FFFF, the one wait state of every SWAP_CTRL write (refused or
             not) and none for SWAP_CTRL reads and misaligned writes
rate         Rate counters and SNAP_SEQ against the testbench's own model:
             fires just before, at and just after a boundary edge, BOUNDARY 0,
             a BOUNDARY write completing at a boundary edge, period 1, SNAP_SEQ
             read around the 64 RATE registers under fires, CNT_CLR, counters
             near the wrap, reset in mid-period, random periods and fires
spy          Spy buffer against the testbench's own model: refusals while
             capturing, a freeze before the buffer is full, a release on a
             marker edge and a fill past the wrap at full occupancy, a freeze
             on a marker edge and on the edge before it, a freeze with nothing
             in flight, reset while freezing and while frozen, and random
             status reads and commands under traffic
readout      Record FIFO and DAQ stream against the testbench's own record
             model: tready always high, random at 8, 20, 50 and 80%, long
             stalls, tready low for 4000 events (overflow and drop count),
             busy hysteresis under changing DAQ_WATER (LOW above HIGH, HIGH 0
             and above 32), CNT_CLR meeting a drop, the full FIFO meeting a
             beat-3 handshake, reset in mid-record, a record at the first edge
             after reset, the T+60 bound and the AXI4-Stream rules at every edge
swap         gv_csr, gv_link_align and gv_model_bank against a model of the
             swap rules: every refusal code, arms for the newest tag, the newest
             plus one and across the tag wrap, an arm for X with a marker of
             tag X-1, X or X+1 at its setup, wait-state and completing edges
             and with the first marker of the run at each edge (refusal code
             and the bank of each event against literal values from the
             specification), a cancel with a marker at each of its edges, the
             one wait state of SWAP_CTRL writes, a corrupt tag while armed,
             commit, DONE,
             DRAIN to the last old-bank decision at LATENCY 58 and 255, window
             accesses at the drain edges, cancels, a cancel or a run disable
             at the commit edge, resets while armed and draining, STATUS bits,
             and random traffic with corrupt tags and close markers
window       gv_model_bank's table window and lane tables against a model of
             the table window of the specification, two lanes: every word of
             both banks written in random order and read back, single words of
             one node of a sibling pair rewritten in random order at the
             closest request spacing and each pair read back whole, every kind
             of refused word, random traffic with bank changes and resets.
             Tree reads of the other bank run at the same time, and every root,
             pair and leaf row read is checked against the words written.
===========  ===================================================================

A testbench with a ``configs.txt`` runs once for each of its lines. The
link_align, sort, csr, spy and readout testbenches also run in the 12-lane
input (``-GOBJ_LANES=12``) as the tests listed below. ``gv_lane_rx`` is
tested inside ``link_align`` and ``gv_unpack`` inside ``sort``, so the four
units of the input path run in both configurations.

===================  ===========================================================
Test                 Content in the 12-lane input
===================  ===========================================================
link_align_input12   The scenarios of ``link_align`` with dense frames on the
                     twelve object lanes and flags on all 16 lanes. Its dense
                     CRC is first checked against frames worked out apart
                     from the testbench, on lanes 2 and 3, and against the
                     standard worked frame read as dense.
sort_input12         The cases of ``sort`` on the 96-slot map, with object
                     lanes 8 to 11 on lanes 12 to 15 and every slot valid at
                     one pT
csr_input12          The register checks of ``csr`` with the counters of lanes
                     12 to 15 and SPY_PAGE
spy_input12          The spy checks of ``spy`` on both pages of an entry
readout_input12      The record checks of ``readout`` with the flags of lanes
                     12 to 15
===================  ===========================================================

3. Top-level tests
==================

The top-level tests are listed in ``dv/top/tests.txt``. ``make test-full`` runs
the tests of ``dv/top/tests_full.txt``: the 200,000-event runs ``physics_full`` and
``physics_track_full``, and the long forms of twelve traffic tests under the same
names, of which ``physics_input12`` also runs 200,000 events. In ``make test`` these twelve
run with fewer events, enough to reach the same cases, edges and cover points,
so that CI stays within its time. The table gives both counts. The tests whose
names end in ``_pair`` use ensembles in which about half of the nodes and feature
cuts read the pairwise entries 56 to 127, with thresholds drawn near the
delta-eta, delta-phi and mass codes of the generated pairs.

A test loads its ensemble through the table window after reset unless its row
carries ``+preload=ram``. The testbench then writes the node words of tree
levels 3 to 5 and the leaf rows straight into the SRAM macro models of the
inactive bank, found by their instance names, in the row and column that the
RAM wrapper gives each word, with every node word merged into its sibling pair
as a window write does. The other table words and the registers still go
through the host port. Then 64 of the preloaded words, taken in turn from the
four RAM tables, are read back through the window and compared. A load while a
run is enabled, an event is in flight or a swap is pending stays on the window.
The tests of the window and of table loading (``powerup``, ``physics`` in both
lists, ``physics_notrack``, ``runconst``, ``swap_table``, ``edge_apb_map``,
``edge_apb_map_min``, ``edge_last_tree``, ``edge_node_words`` and
``edge_reset_apb``) keep the whole load on the window. The agreement runs
preload as well. In the default build the preload shortens ``empty`` from
248,420 clocks to 27,620.

Every node of the block is an oblique split (interface specification, section
8.1). The older ensembles hold axis splits only (wa = 1, wb = 0). The tests
whose names contain ``_oblique`` or ``_mixed`` use ensembles whose nodes are all
oblique or a mix of axis and oblique splits, with weights of -128, 0 and 127,
thresholds at the limits of the sum and at the always-left and always-right
values, and nodes with one used and one unused feature.

In the rows run with ``+nodes=``, the testbench evaluates every event's scores
again from the table words of the event's bank, node by node as section 8 of the
interface specification gives them, compares them with the model, and counts
the nodes met. With ``+nodes=oblique`` the test also fails unless oblique nodes
(both weights non-zero) were evaluated and some of them took their default
direction on an invalid feature, and with ``+nodes=mixed`` unless axis nodes
were met as well and some node ignored an invalid unused feature.

In every traffic test the lane skews are drawn from 0 to 16 clocks, with lane 0
at 0 and lane 7 at 16, and the markers are 8 clocks apart unless stated. In the
builds with track lanes, lanes 8 to 11 carry track frames in every traffic
test, with the skews and faults of the object lanes, and every record's beat 3
is compared with the model. The tests other than the swap and trigger rule
tests (section 3.1) and the track tests (section 3.3) are listed below. Each
test runs in one of five builds, given in the second column of
``dv/top/tests.txt``. The default build (32 tree lanes) runs the tests of full
occupancy, latency, scoring, the oblique and mixed ensembles, the table window
and the lane blocks, swaps at both latency limits and a spy freeze. The minimum
build runs the tests whose names contain ``_min``. The 8-lane build, with every
option of the default build and TREE_LANES = 8, runs the tests whose behaviour
does not depend on the lane count: the trigger rules, the rate counters, the
spy edges and its reset, DAQ back-pressure, the swap scenarios other than
``swap_58``, ``swap_255``, ``swap_table`` and ``swap_min``, and the edge tests
other than the table and lane block tests. It holds a quarter of the table
words, and it is the build that ``make pnr`` lays out and that the netlist
test runs. Its lanes take the trees of the first eight lane blocks of each
ensemble. The no-track build runs ``physics_notrack`` only, and the 12-lane input
runs the tests of section 3.4. These are the
8-lane tests.

``rules_*`` (except ``rules_min``), ``rate_boundary``, ``rate_boundary_random``,
``spy_full_255``, ``spy_edges``, ``spy_reset``, ``physics_daq_*``,
``latency_255_daq_block``, ``degraded_daq_*``, ``reset_daq_stall``,
``swap_marker``, ``swap_first``, ``swap_wrap``, ``swap_corrupt``,
``swap_disable``, ``swap_cancel``, ``swap_reset``, ``swap_stall``,
``edge_latency``, ``edge_status``, ``edge_spacing``, ``edge_restart``,
``edge_restart_255``, ``edge_cnt_clr``, ``edge_counter_edges``, ``edge_align``,
``edge_objects``, ``edge_prescale_swap``, ``edge_prescale_swap_255``,
``edge_spy_degraded``, ``edge_daq_water``, ``edge_skew_max``,
``edge_skew_max_clean``, ``edge_rate_reset`` and ``edge_reset_apb``.

=====================  =========================================================
Test                   Content
=====================  =========================================================
model_selftest         The model's own checks against values worked from the
                       interface specification (CRC, keys, mass codes, scores,
                       counters with their step and clear edges, and register
                       rules), with no RTL
powerup                100 events from random initial state, with every register
                       and lane counter read at its reset value first, and
                       CNT_CLR under a running run
physics                2,500 events at full occupancy (10,000 in
                       ``make test-full``)
physics_skewed         1,500 events, an ensemble with most trees in class 0
physics_saturate       1,000 events, an ensemble whose scores saturate at both
                       ends
latency_58             500 events at LATENCY 58, every decision at exactly 58
latency_255            500 events at LATENCY 255
latency_58_mixed       500 events of a mixed ensemble at LATENCY 58
latency_255_mixed      500 events of a mixed ensemble at LATENCY 255
degraded               2,000 events (5,000 in ``make test-full``) with faults on up to two lanes in 45% of
                       the events: CRC errors, wrong tags and lane fields, late,
                       early and missing frames, truncated frames, frames with
                       no start, orphan words, gaps in valid, duplicate frames,
                       tag jumps and close markers, with half of the markers
                       8 clocks apart and the rest 9 to 30
degraded_heavy         3,000 events with faults on up to eight lanes in 95% of
                       the events
empty                  300 events with every object absent
reset                  Reset of 2 to 9 clocks in mid-traffic with a table read
                       waiting, ending on a marker edge, then an APB access and
                       a lane start word at the first edge after reset, and a
                       new run on the surviving tables
reset_on_decision      The same with the reset meeting a due decision, at
                       LATENCY 60
runconst               Register map corners, run-constant writes refused during
                       traffic and while busy and taken when idle, a LATENCY
                       write of 57 refused and one of 58 taken while idle, and
                       a new run on the other bank
physics_min            2,000 events (5,000 in ``make test-full``)
degraded_min           3,000 degraded events
physics_daq_random     Physics traffic with the ``random`` DAQ mode, 2,000
                       events (6,000)
physics_daq_stall      Physics traffic with the ``stall`` DAQ mode, 2,000
                       events (6,000)
physics_daq_block      Physics traffic with the ``block`` DAQ mode, 2,500
                       events (8,000)
latency_255_daq_block  LATENCY 255 with the ``block`` DAQ mode, 2,000 events
                       (5,000)
degraded_daq_random    Degraded traffic with the ``random`` DAQ mode, 2,000
                       events (4,000)
degraded_daq_block     Degraded traffic with the ``block`` DAQ mode, 2,000
                       events (6,000)
reset_daq_stall        The reset test with the ``stall`` DAQ mode
physics_min_daq_block  Physics traffic in the minimum build, ``block`` DAQ
                       mode, 2,000 events (6,000)
rate_boundary          The rate counter scenarios below, 2,000 events (4,000)
rate_boundary_random   The same with the ``random`` DAQ mode at LATENCY 200
spy_full_58            The spy buffer frozen full and read whole, LATENCY 58
spy_full_255           The same at LATENCY 255 with the ``stall`` DAQ mode
spy_edges              Freeze and release at marker edges, a freeze before 512
                       events, and a freeze with nothing in flight
spy_reset              Reset while freezing and while frozen
spy_min                Spy refusals in the build without the spy buffer
rate_min               The rate counter scenarios in the minimum build
physics_pair           3,000 events, about half of the nodes and cuts on
                       pairwise entries
degraded_pair          3,000 degraded events, pairwise ensemble of depth 6
empty_pair             300 events with every object absent, pairwise ensemble
physics_pair_min       2,000 events of a pairwise ensemble in the minimum
                       build, where every pairwise entry is invalid
physics_oblique        2,000 events at full occupancy, every node oblique
physics_mixed          2,000 events at full occupancy, axis and oblique nodes
physics_mixed_min      1,000 events of a mixed ensemble in the minimum build,
                       where oblique nodes on pairwise entries take their
                       default direction
degraded_oblique       2,000 degraded events on a mixed ensemble, so oblique
                       nodes meet invalid used and unused features
empty_oblique          300 events with every object absent, oblique ensemble
physics_full           200,000 events at full occupancy on a mixed ensemble,
                       none dropped (``make test-full``)
=====================  =========================================================

3.1 Float64 agreement
---------------------

The agreement test compares the accept bit seen at the decision port with a
float64 evaluation of the same ensemble. The default build's testbench runs each
ensemble with ``+dump=FILE``, which writes every event's object and track
words and its port accept. The agreement script writes the ensemble as an ONNX graph with the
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

The track entries are computed from the dumped track words by a NumPy
implementation of the track selection, histogram, windows, arg-max and
association of the interface specification (section 7.8), written apart from
the model and evaluated in float64. Every track entry is an integer in its key
units, so the t - 1/2 LSB rule applies to it as well. Because the model and
this implementation follow the same rule, the tests of section 3.3 and the
vertex unit test also check the vertex bin against the generated vertex.

The ensembles are nine random recipes that do not read the track entries
(axis, oblique and mixed nodes across depths 1 to 6 and the three class
splits, two of them on the pairwise entries), six recipes whose nodes and
feature cuts read the track entries, each with its own track parameters, and
one ensemble fitted by a NumPy gradient-boosting script (64 trees of depth 5,
logistic loss) on synthetic events with a heavy resonance decaying to two jets
or two leptons over QCD-like jets. Every synthetic event has a hard-scatter
vertex among pileup tracks spread uniformly in z0, except 3% with no track,
and the resonance gives the vertex more and harder tracks, so the fit uses
the track entries. The fitted ensemble is run on events that the fit did not
use, passed to the testbench with ``+objects=FILE`` as object and track
words. The events of the track recipes come from the testbench's generator,
also a hard-scatter vertex among pileup tracks. ``make agreement`` runs
117,500 events, 75,000 of them on the ensembles that read the track entries,
and ``make test`` runs 6,462 of the same kind (test ``agreement``). Both fail
below 99.8% or on any missing input. ``make agreement`` also fails below
100,000 events, when half or fewer of them are on ensembles whose nodes read
the track entries, or when no ensemble has axis nodes, or none has two-feature
nodes, on the track entries. Each ensemble runs as a part of its own, which
writes its event counts to a result file. A check that starts after the last
part applies these criteria to the sum of all parts, and fails when a part has
failed or left a result that is missing or cannot be read.

``make agreement`` also runs the 12-lane input on its own harness, as five
parts (``in12_uniform``, ``in12_pair``, ``in12_oblique``, ``in12_deep`` and
``in12_track``) with 20,000 events in all. Its testbench dumps the 96 object
words of each event, and NumPy computes the float features from the 96-slot
map. A check of its own applies the 99.8% criterion to these parts and fails
below 20,000 events. ``make test`` does not run them.

``dv/scripts/track_eval.py --check`` compares the NumPy vertex and track
entries with the model's through its DPI-C entry on 20,000 random events
with random track parameters, and the worked examples of the interface
specification. No make target runs it.

Every top-level test runs a trigger rule checker on the decision port. It follows
the rule registers, LATENCY and RUN_EN through the host writes that completed
without an error, and at every accept counts the accepts among the last W events
of each enabled rule, with the events before the run counted as accepted. More
than N fails the test.

Every top-level test checks the wait states of each APB transfer: none for a
register access, exactly one for every write of SWAP_CTRL, and one to four for a
table or spy access, refused or not. Every address from 0x10000 to 0x7FFFF
counts as a table access, the refused range 0x10000 to 0x2FFFF included. In
every access clock the testbench also inverts the marker, tag and lane inputs,
evaluates the block again without a clock edge, and fails if PREADY, PSLVERR or
PRDATA changes, because the response must come from registered state and the
APB inputs only. The model checks a SWAP_CTRL write at its wait-state edge. The swap tests check the bank of every
event against the use case (old bank before the armed tag, new bank from it) as
well as against the model, and the two ensembles of a swap test must give
different scores on at least 90% of the events.

The model checks every read of STRAY and TRUNC at the edge where it completes,
because the specification states their step edges. The other counters and
LAST_TAG are checked only when more than six edges have passed since the last
marker, lane word, event read or decision.

The swap and trigger rule tests are listed below.

================  ==============================================================
Test              Content
================  ==============================================================
swap_58           Four swaps back to back under full occupancy at LATENCY 58,
                  arms refused while armed and draining, a table read at the
                  last drain edge and a table write after it
swap_255          The same at LATENCY 255
swap_min          The same in the minimum build
swap_stall        swap_58 with the DAQ sink in stall mode, so that commits
                  and drains meet readout stalls and busy
swap_oblique      Two swaps under full occupancy, from a bank with an
                  axis-only ensemble to one with an oblique ensemble and back
swap_marker       Arms for events in the pipeline and at newest + 0x7FFF and
                  newest + 0x8000. An arm for X with its setup, wait-state or
                  completing edge at the marker edge of X - 1, X or X + 1 (nine
                  cases, accepted for X - 1 and for X at the completing edge,
                  where that event takes the new bank, refused NOT_AHEAD
                  otherwise). Tags jumping from X - 2 to X + 1 at the
                  wait-state edge (refused) and at the completing edge
                  (accepted, new bank).
swap_first        Arms for the first tag of a run and the tag after it, with
                  the setup, wait-state or completing edge at the first marker
                  of the run. At the completing edge the arm is refused
                  NO_MARKER and the event takes the old bank.
swap_wrap         Newest 0xFFF0 armed for 0x0005, with no event between the arm
                  and the tag and with traffic through the wrap, and newest + 1
                  after an idle gap, with an arm completing at its commit edge
                  (refused BUSY with no old-bank event left)
swap_corrupt      One tag in the new half before the armed tag and one in the
                  old half between the armed tag and the next
swap_disable      The run disabled while armed, a new run from tag 0 on the
                  other bank, and a run disable completing at the commit edge
swap_table        Back-to-back table reads and writes while armed and draining,
                  the last drain edge refused and the edge after it served, and
                  arms completing at those two edges
swap_cancel       NO_MARKER, NOT_ARMED, BAD_CMD, a write with neither bit, a
                  write with PSTRB 0x7 (one wait state) and one to 0x019 (none),
                  an arm whose wait-state edge is the first marker of a run, and
                  a cancel before the tag, with its wait-state or completing
                  edge at the marker edge of the armed tag, and completing at
                  the commit edge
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
with LATENCY 58 and 255, freeze at a marker edge and one edge before it, freeze
before 512 events were captured, release at a marker edge and refill, reset
while freezing and while frozen, and check every refusal. The minimum build
runs the rate counters (``rate_min``) and the refusals of the spy window and
SPY_CTRL without the spy buffer (``spy_min``).

3.2 Boundary tests
------------------

The tests whose names begin with ``edge_`` each drive one rule of the interface
specification at its boundary value, or two requests that meet at one edge. The
stimulus is scripted edge by edge where the case needs it. Besides the model
comparison of every decision, record and read, each test checks the values that
the specification states for its case directly, such as a refusal, a STATUS bit
at a given edge, a counter value or a lane's flags, so that a fault shared by
the model and the design is also found. They are listed below.

======================  ============================================================
Test                    Content
======================  ============================================================
edge_latency            Nine runs that change LATENCY between 255, 58, 59, 64 and
                        200. The write is refused two edges before and at the
                        decision edge of the last event, taken at the edge after it
                        or the one after that with an idle marker at the same edge,
                        and the next run starts at once. Once, while idle, a write
                        of 57 is refused and leaves LATENCY unchanged, and a write
                        of 58 is taken. STATUS RUN_EN and BUSY at the first marker
                        of each run and one edge later.
edge_status             STATUS read at the first marker of a run plus 0 to 3 edges,
                        after a run disable with events in flight, and one edge
                        before, at and after the last decision edge (section 3.1)
edge_spacing            Markers 7 and 8 clocks after an opened event, drops in a
                        row, the spacing kept over a run disable and enable, idle
                        markers that do not count, a marker five clocks after an
                        event that reset discarded (opened), and orphan words and
                        truncating starts at the completing edge of a RUN_EN write
                        and the edge after it, each with exact counter values
edge_restart            The always-firing trigger with prescale 3 and rule 0 at
                        W 5, N 2 over four runs: a disable at a marker edge and an
                        enable two edges later with seven events in flight, a first
                        event with a tag out of sequence, an enable at a marker edge
                        (idle marker) and a CNT_CLR write with RUN_EN 1, which is no
                        run start. Prescaled bit, rule flag and accept of every
                        event are checked against the prescale and rule steps
                        written out in the test.
edge_restart_255        edge_restart at LATENCY 255, with up to 26 events in flight
                        at each run start
edge_cnt_clr            CNT_CLR with RUN_EN 1 under degraded full-rate traffic
                        with rule 0 enabled: the run, the record event numbers and
                        LAST_TAG go on, and the counters after the traffic match
edge_counter_edges      STRAY after an orphan and a frame with an unknown tag and
                        TRUNC after a truncating start, read one and two edges
                        after the word (old value) and three edges after it (new
                        value). EVENTS, MARKER_DROP and MARKER_IDLE read at the
                        edge after the marker (old value) and the edge after that
                        (new value), and ABSENT read at T+27. CNT_CLR at the edge
                        after a marker that opens an event (cleared) and at the
                        marker edge (kept), and at the edge of each of the three
                        words and one edge after it (kept) and two edges after it
                        (cleared).
edge_align              Three rounds of six scripted events: frames starting at
                        T-1, T, T+16 and T+17, trailers at T+23 and T+24 with idle
                        clocks, a truncated frame, a CRC error beside a good frame,
                        a duplicate, a wrong lane field, an unknown tag, an orphan,
                        a frame with no start bit, a late frame of one event under
                        rule 2 for the next, a frame of the next event before its
                        marker, and two events with one tag. Every lane's good bit
                        and flags are checked against section 5.
edge_objects            Scripted objects: sixteen jets of one pT, invalid objects
                        of higher pT, a valid pT of 0, saturated HT and lepton sum,
                        delta-phi across the wrap and at half a turn, delta-eta
                        4095, the worked examples of the mass code, every object
                        absent, and jets on lanes with CRC errors. Leading slots
                        and feature entries are checked against sections 6 and 7.
                        It runs in both builds (``edge_objects_min``).
edge_prescale_swap      Prescale 3 in one bank and 4 in the other on the
                        always-firing trigger, rule 0 at W 7, N 2, over two swaps,
                        a cancel at the marker edge of the armed tag and a corrupt
                        tag while armed, checked as in edge_restart. A BANK_SEL
                        write (refused) and a STATUS read complete at the commit
                        edge, with a table read and a SWAP_STATUS read after it.
edge_prescale_swap_255  edge_prescale_swap at LATENCY 255, so every drain is long
edge_apb_map            Under traffic, every word of the register space read and
                        every register that is not plainly writable written
                        (refused), misaligned reads and writes in the registers,
                        the model-wide tables and a lane block, writes with PSTRB
                        not 0xF, a read with PSTRB 0, the unmapped ranges and the
                        spy window while running, BUILD (natural latency 58,
                        version 1.2), and the unused bits of a class word and a
                        base score. The table window refuses 0x10000 to 0x2FFFF,
                        model-wide words not listed, the words of heap index 63
                        of trees 0 and 7 and offsets 1281 to 2047 of the first
                        and last lane block. It serves the first and last node
                        words, leaf rows and class words of those blocks and the
                        last word of each model-wide table. It runs in both
                        builds (``edge_apb_map_min``).
edge_apb_read           The master changes PWDATA at every clock of a read and
                        drives PSTRB low, which APB allows. ID is read with its
                        setup phase at the first edge after reset. Then under
                        traffic the registers from 0x000 to 0x1FC are read, words
                        of every kind of the window bank are written and read back,
                        window holes are read, and three entries of a frozen spy
                        buffer are read whole with the spy refusals. Table and spy
                        reads take wait states, so PWDATA also changes while PREADY
                        is low.
edge_spy_degraded       Spy buffer frozen under degraded traffic and read whole.
                        The object words of every lane that is not good read as
                        zero, and the flags and tag words match the record.
edge_daq_water          DAQ_WATER with HIGH 0, HIGH 63, LOW above HIGH and LOW
                        equal to HIGH, and a scripted ready that takes beat 3 of
                        the oldest record at the arrival edge of a record into a
                        full FIFO, with CNT_CLR at a drop edge and one edge after it
edge_skew_max           Every lane at skew 16 with lane faults at full occupancy,
                        so every good trailer arrives at T+23, and a late frame
                        keeps its lane late until a missing or truncated frame.
                        In ``edge_skew_max_clean`` there are no lane faults and
                        every lane of every event must be good.
edge_rate_reset         Reset in mid-period with boundaries running, then fires
                        counted long before BOUNDARY is written again, all in the
                        first snapshot
edge_reset_apb          Reset falling at the wait-state edge and at the completing
                        edge of a SWAP_CTRL arm, at the completing edge of a
                        BOUNDARY write and of a cancel while armed. Nothing of the
                        cut transfer remains, and the first transfers, a new run
                        and a swap after each reset act normally.
edge_last_tree          Two models whose only non-zero leaf is leaf 63 of tree 7,
                        reached when an oblique root goes right: 100 in class 0 on
                        lane 0 in one bank, -300 in class 1 on the last lane in
                        the other. Each bank runs 300 events at LATENCY 58. Every
                        score and accept is checked against the testbench's own
                        evaluation of the root node, and both directions and both
                        accept values must occur.
edge_node_words         Three sibling pairs per level (the root alone at level 0)
                        on lane 0, the last lane and one between, rewritten one
                        32-bit word at a time in random order, six times each,
                        with random unused bits. Each write is followed at once
                        by reads of every word of the pair, which must hold the
                        values written, the sibling and the node's other word
                        unchanged. Then every word of each pair is written back
                        to back and read, and 600 events run on that bank.
======================  ============================================================

3.3 Track tests
---------------

The tests below drive the track lanes and the vertex on purpose. Their
ensembles use the track entries 128 to 143 in about half of their nodes and
feature cuts, with thresholds drawn near the values of the generated events,
and a few use the never-valid indices 142 to 255. Each of these ensembles
carries its own track parameters, which the testbench writes into the bank
with the rest of the tables. All of them run in the default build, except
``physics_notrack``, which runs in the no-track build.

Besides the model comparison of every decision, record and read, the tests
run with ``+vertex=`` (and ``degraded_track``) check each event's vertex
against the vertex that the generator placed. The usable tracks within 31 z0
codes of the generated vertex form its cluster, which lies in one bin or two
neighbouring bins. When the cluster weighs more than twice all other usable
tracks, every window away from the cluster sums less than a window over it,
so the vertex must exist, lie in a cluster bin within one bin of the generated
vertex, and have a peak of at least the cluster's weight. The same check
recounts the usable tracks and the leading pT from the selection rules, and
compares the track words of the aligned read with the words sent. With
``+vertex=swap`` it also requires that the other bank's track parameters give
another vertex in at least a quarter of the events with a vertex.

==================  ==============================================================
Test                Content
==================  ==============================================================
physics_track       2,000 events at full occupancy on a mixed track ensemble,
                    with the node-by-node score check of ``+nodes=check``
degraded_track      2,000 events at full occupancy with faults on one or two
                    track lanes in half of the events while the object lanes
                    are clean: CRC errors, lane fields of another lane (object
                    lanes, lane numbers up to 15 and the release 1.1 field 2n),
                    tags of no open event, frames late beyond the window (their
                    start at T+17 to T+23), and missing and truncated frames. A
                    late frame takes the place of the frames of its lane that it
                    overlaps. Every object lane must be good, a faulted lane not
                    good, a CRC error must set the crc flag and a wrong lane or
                    tag the tag flag, and a lane with no fault within two events
                    either side must be good. Each fault kind and each of the
                    four flags on each track lane must occur.
swap_track          Four swaps under full occupancy between two track ensembles
                    whose track parameters differ, checked as ``swap_58``, with
                    ``+vertex=swap``
reset_track         Reset in mid-traffic with object lane 0 and track lane 8 at
                    skew 0, so both start words meet the marker at the first
                    edge after reset, where a read of the track selection word
                    is set up. The eight track parameter words read back as
                    loaded, and a new run finds vertices again.
latency_58_track    500 events of a track ensemble at LATENCY 58, every decision
                    at exactly 58
latency_255_track   500 events of an oblique track ensemble at LATENCY 255
spy_track           The spy buffer frozen full at full occupancy, with a fault on
                    one lane in a fifth of the events (CRC error, wrong lane
                    field, missing or duplicate frame). Words 112 to 189 and 255
                    of every entry are read. The track words must be the words
                    sent on a good lane and zero on a lane that is not good,
                    word 130 and record beat 3 must hold the flags of lanes 8 to
                    11, z_PV, the peak and the associated count at the bits of
                    the interface specification, and words 131, 188, 189 and
                    255 are refused.
track_vertex_bins   48 scripted events in three banks of track parameters, each
                    checked against z_PV, peak, associated and usable counts
                    and entry keys worked out by hand: a single usable track,
                    every track in bin 0, 1, 32, 62 and 63, ten tracks of weight
                    100 in one bin and one of weight 5 two bins below, two
                    windows with equal peaks, the middle bin winning a window's
                    tie and the lower outer bin winning an outer tie, weights
                    at a clip of 200 and of 1023, saturated pT sums, tracks at
                    exactly each eta region's association window and one code
                    outside it, tracks on the first eta bound, eta bounds out of
                    order, association windows of 0 and 4095, no usable track
                    among 28 words and with no track word, a heavy track failing
                    each selection rule alone (a CRC error on its lane for the
                    lane rule) and one at the stub and chi2 limits, leading
                    tracks of equal pT, and a clip of 0, which leaves usable
                    tracks but no vertex
physics_notrack     A short run in the no-track build with track frames on lanes 8
                    to 11. Every track entry is invalid, the counters and flags of
                    lanes 8 to 11, record beat 3, the track words of the spy and
                    the track parameter words read zero, and BUILD.TRACK is 0.
physics_track_full  200,000 events at full occupancy on an oblique track
                    ensemble, none dropped (``make test-full``)
==================  ==============================================================

3.4 Twelve-lane input tests
---------------------------

The tests below run in the 12-lane input build (``input12``, the default build
with OBJ_LANES = 12), in which the testbench drives 16 lanes. Object lanes 0 to
7 are lanes 0 to 7 and object lanes 8 to 11 are lanes 12 to 15, and every
object lane sends the dense frame. The testbench forms each dense frame with
its own CRC routine, written from the interface specification (section 4.2)
and checked against its worked example, so the frames do not depend on the
model's CRC. The lane skews are drawn from 0 to 16 clocks over all 16 lanes,
with lane 0 at 0 and lane 15 at 16. Besides the model comparison of every
decision, record, counter and read, the dense tests check the model's own
results where the specification fixes them, as the table gives. Every row
preloads the RAM tables.

A standard frame whose dense reading passes the CRC exists only on a lane
whose number has even parity (0, 3, 5, 6, 12 and 15). The CRC generator has
the factor x + 1, so a CRC has the parity of its message and initial value.
Taken through both CRCs with bits 19:16 of the trailer at zero, the dense CRC
of a standard frame then has the parity of its CRC field exactly when the lane
number has even parity. On the other six object lanes a standard frame always
takes rule 1, so ``std_frames_input12`` requires them never to be good and
``matched_crc_input12`` uses the six lanes of even parity.

=====================  =========================================================
Test                   Content
=====================  =========================================================
physics_input12        400 events at full occupancy, every lane good
                       (200,000 in ``make test-full``, with the node-by-node
                       score check)
degraded_input12       1,200 events with faults on up to four of the 16 lanes
                       in 45% of the events: the faults of ``degraded``, and on
                       the object lanes wrong CRC nibbles, wrong tag nibbles,
                       standard frames, frames whose CRC carries another lane's
                       number, and in 2% of the events two object lanes'
                       frames exchanged. Every lane must be flagged at least
                       once and each kind must occur.
skew_max_input12       300 clean events with every lane at a skew of 16 clocks,
                       every lane good
reset_input12          Reset in mid-traffic, as ``reset``
latency_58_input12     300 events at LATENCY 58, every decision at exactly 58
latency_255_input12    300 events at LATENCY 255, every decision at exactly 255
swap_58_input12        Two swaps under full occupancy, checked as ``swap_58``
spy_full_input12       The spy buffer frozen full at full occupancy. Every word
                       of page 0 and page 1 of 64 entries (the first, the last,
                       the oldest and 61 drawn from the seed) is read, with the
                       refused words past the end of each page, SPY_PAGE
                       writes are refused while not frozen, and a release with
                       page 1 selected returns SPY_PAGE to 0.
daq_block_input12      600 events with TREADY low for long stretches, as
                       ``physics_daq_block``
std_frames_input12     300 events with a standard frame on every object lane.
                       The flags come from the model. Every track lane must be
                       good, no lane of odd parity may be good, and the CRC
                       flag must be set on at least 99% of the object lane
                       events.
matched_crc_input12    400 events. In every 16th event one lane of even parity
                       sends a standard frame whose dense CRC has been made to
                       match, in turn with a dense tag that no open event
                       carries and with the event's own tag. The first must
                       give the tag flag on that lane and raise STRAY, the
                       second must be held, with the trailer read as object
                       word 7 and bits 19:16 of every word read as zero.
exchange_input12       300 events, a quarter of them with two object lanes'
                       frames exchanged. Each exchange must set the CRC flag on
                       exactly its two lanes, with every other object lane good.
equal_pt_input12       300 events with all 96 slots valid and one pT per event.
                       The leading objects must be slots 0 to 3, 32, 33, 56,
                       57, 72 and 73, and the counts 32, 24, 16 and 16.
tag_nibble_input12     400 events with a wrong tag nibble on up to three object
                       lanes in 30% of the events, the CRC made to match. The
                       changed tag is at least five away from the sent one, so
                       no open event carries it. Each of words 0 to 3 must
                       carry a wrong nibble, and the tag flags on object lanes
                       must be at least as many as the wrong frames.
empty_input12          300 events with every object absent, as ``empty``
counts_input12         400 events in which each type has every slot valid, all
                       but one, none, one or a random share, with one pT, four
                       pT values, pT rising with the slot or random pT, and
                       absent, wrongly typed and absent 65535 words in the
                       other slots. CRC and tag nibble faults on up to two
                       lanes in 20% of the events. The model's counts and
                       leading slots must equal a ranking worked out from the
                       sent words and the good lanes, and every count must
                       reach its maximum and zero. The probe ensemble
                       ``in12_probe`` makes trigger bit i its cut i alone, on
                       the counts at their limits (32 and 31 jets, 24 and 23
                       e/gamma, 16 and 15 muons and taus), the fields of the
                       ten leading objects, entries 52 and 53 and sums 0 to 5,
                       so the raw bits of every record show them.
skew_faults_input12    600 events with every lane at a skew of 16 clocks and
                       the faults of ``degraded_input12`` in 12% of the events.
                       Each lane flag must occur.
cnt_clr_input12        CNT_CLR under degraded traffic, as ``edge_cnt_clr``, with
                       counters of lanes 12 and 15 read under traffic
apb_map_input12        The register sweep of ``edge_apb_map`` with the lane
                       counters of lanes 12 to 15 and SPY_PAGE served, the words
                       0x3F8 and 0x3FC refused, SPY_PAGE 0 while the spy runs,
                       and BUILD with bit 12 set
spy_edges_input12      The freeze and release edges of ``spy_edges``, with 24
                       entries of each frozen buffer read whole. While
                       freezing, page 1 is selected by writes repeated until
                       one is taken, each checked against the model, and it
                       must stay selected over refused FREEZE and SPY_CTRL
                       writes. Page 1
                       refusals (words 80, 81, 131, 188 and 255, an entry not
                       held, a write) are made in every frozen buffer, the
                       page selected by writes with every other bit set.
spy_reset_input12      The resets of ``spy_reset``, the one while frozen with
                       page 1 selected. SPY_PAGE must read 0 after it.
spy_degraded_input12   ``edge_spy_degraded`` over both pages: the object words of
                       every lane that is not good read as zero on page 0 or
                       page 1, and spy word 130 carries the flags of lanes 12
                       to 15 in bits 31:16. 16 entries are read whole.
neighbour_tag_input12  600 events. In every 8th event one object lane, in turn,
                       sends a frame with the dense tag of an event one to three
                       before or after its own and a matching CRC. The own event
                       must not be good on that lane, and the skew flag (rule
                       3a), the tag flag of a duplicate (rule 3c) and STRAY
                       (rule 2) must each occur.
physics_track_input12  400 events at full occupancy on the ensemble
                       ``in12_track``, whose nodes and cuts use the track
                       entries, with the vertex and node-by-node score checks
                       of ``physics_track``
degraded_max_input12   1,000 events with faults in 95% of them on up to all 16
                       lanes, with the checks of ``degraded_input12``
counter_edges_input12  240 events 64 clocks apart, each with one object lane's
                       frame refused in turn over the twelve object lanes, by a
                       changed CRC nibble (CRC flag) or a tag far from every
                       open event (tag flag and STRAY). The flag counter must
                       hold its old value at T+25 and include the event at
                       T+27. STRAY must hold its old value at the first and
                       second edge after the trailer and the new value at the
                       third and fourth.
powerup_input12        100 events as ``powerup``, with the reset values of
                       SPY_PAGE and of the counters of all 16 lanes, BUILD
                       read, and CNT_CLR with the run enabled
=====================  =========================================================

The mutant rows of this build are M153 to M164 (mutant notes, section 1). The
three rows on the dense frame in ``gv_lane_rx`` and ``gv_link_pkg`` run
``link_align_input12``. The row on the 96 slots of ``gv_unpack`` and the three
rows on the sort run ``sort_input12``, and the three rows on the spy pages run
``spy_input12``. M156 and M161 did not build and left the table.

4. Formal proofs
================

``make formal`` runs SymbiYosys proofs of the units whose correctness is an
invariant. Each job has a small harness in ``dv/formal/<job>`` that instantiates
one unit, drives its inputs under assumptions taken from the interface
specification, and states the properties as immediate assertions, because the
proof front end takes no SVA sequences or implications. Every proof starts from
an arbitrary state, holds reset low for the first edge and lets reset fall
again at any later edge. A failed assertion, an undecided induction, a time-out,
an error or a missing status file fails the target, and so does a cover task
with an unreached cover point.

4.1 Proofs
----------

Each job is listed below with what its harness asserts and the size it runs
at. Sizes are those of the package unless given. A reduced package constant is
set by ``make`` in a copy of the package under ``build/formal``, and the target
fails if the copy does not carry it.

=======  ==============  ===========================================================  ================================
Job      Unit            Properties                                                   Size
=======  ==============  ===========================================================  ================================
readout  gv_readout      Held count, busy and DAQ_DROPS against a reference count.    4 records (DAQ_RECORDS 4)
                         Record order, loss and duplication by two marked records.
                         Every beat's content and TLAST. No overflow or underflow.
                         TVALID held and TDATA and TLAST stable until TREADY, zero
                         data while idle, the first beat by T+59.
swap     gv_swap         Each event's bank from its own tag. Commit on the second     TAG_W 4 and 4 events in flight
                         of two in-sequence events at or after the armed tag.         (LATENCY_MAX 31)
                         DRAIN against the banks of the events in flight. ARMED
                         and the armed tag. One outcome per SWAP_CTRL command, with
                         the refusal code in the order of priority.
latency  gv_final        Every decision exactly LATENCY - 57 edges after its record,  full size (LATENCY_MAX 255, LATENCY
                         with its own tag and accept, and no decision at any other    58 to 255)
                         edge. The line never holds more than
                         ceil((LATENCY - 57) / 8) + 1 decisions and never fills.
rules    gv_final        Each rule's count at every event equals the accepts among    full size (4 rules, W from 1 to
                         the last W - 1 decisions, with the events before a run       256)
                         counted as accepts. No W consecutive events hold more than
                         N accepts. The count at each step between events.
menu     gv_menu         The pending entry read at each event's score edge holds      full size
                         exactly that event's 64 feature-cut results. The count is
                         the events written and not yet scored. No overflow or
                         underflow.
align    gv_link_align,  The filling slots of a lane are exactly the frame in         full size, lane 0 driven
         gv_lane_rx      progress and the frame awaiting its verdict. A held slot
                         belongs to exactly one event and every held frame is in a
                         held slot. A done slot was released at the last edge. A
                         new frame takes a free slot. A held frame never outlives
                         its event. A start word with no frame in progress finds at
                         most three of the four slots taken (section 4.3).
apb      gv_csr,         A refused access returns zero in PRDATA, writes no           full size
         gv_csr_decode   register, clears no counter and sends no table request, spy
                         command or swap command (a swap refusal sets only CODE).
                         Misaligned, strobed, unmapped and read-only accesses are
                         refused.
node     gv_tree_node    The lemmas of the combine stage and of the register stage    full size
                         that join into the direction of interface section 8.1,
                         with the default rule (section 4.5).
=======  ==============  ===========================================================  ================================

The results are listed below. The times are those of one run of ``make
formal`` on the shared machine under a load of about 6 to 15, and the two
alignment tasks were timed in a run of their own. The node tasks were timed one
at a time, each held to one core. They are a guide only.
``make formal`` runs every task.

===============  ======================================  ========  ========  ===
Task             Engine and depth                        Result    Time      CI
===============  ======================================  ========  ========  ===
readout.prove    k-induction, depth 4 (yices)            PASS      21 s      yes
readout.cover    cover, depth 40 (yices)                 PASS      4 s       yes
swap.prove       PDR                                     PASS      3 s       yes
swap.cover       cover, depth 40 (yices)                 PASS      3 s       yes
latency.prove    k-induction, depth 1 (bitwuzla)         PASS      245 s     yes
rules.prove      k-induction, depth 1 (bitwuzla)         PASS      129 s     yes
menu.prove       k-induction, depth 24 (yices)           PASS      38 s      yes
apb.prove        k-induction, depth 8 (yices)            PASS      2 s       yes
apb.cover        cover, depth 12 (yices)                 PASS      4 s       yes
align.prove      k-induction, depth 4 (yices)            PASS      10 s      yes
align.cover      cover, depth 40 (yices)                 PASS      13 s      yes
node.rows        k-induction, depth 1 (yices)            PASS      7 s       yes
node.range       k-induction, depth 1 (yices)            PASS      1 s       yes
node.bias        k-induction, depth 1 (yices)            PASS      1 s       yes
node.operands    k-induction, depth 1 (yices)            PASS      2 s       yes
node.level0      PDR                                     PASS      45 s      yes
node.level1      PDR                                     PASS      25 s      yes
node.level2      PDR                                     PASS      5 s       yes
node.level3      PDR                                     PASS      4 s       yes
node.level4      PDR                                     PASS      2 s       yes
node.prefix      k-induction, depth 1 (yices)            PASS      1 s       yes
node.compare     k-induction, depth 1 (yices)            PASS      11 s      yes
node.capture     k-induction, depth 2 (yices)            PASS      2 s       yes
node sweep       weight sweep in simulation (4.5)        PASS      42 s      yes
===============  ======================================  ========  ========  ===

The cover tasks reach the cases that the proofs are about (a commit meeting a
cancel or a run disable, DRAIN after a cancel, each refusal code, a drop meeting
a beat-2 handshake, a stall in mid-record, refusals of every kind, served
table reads and a start word that finds three frame slots taken), so no proof
holds only because its assumptions exclude the case. ``make formal`` took 8
minutes in that run.

4.2 Harness abstractions
------------------------

The harnesses replace parts of a unit that a property does not depend on, so
that each proof is over every value those parts could produce.

* The readout RAM wrapper is replaced by a model of its contract: read data is
  defined only in the clock after an enabled read and is free at any other
  time. Records carry one of three symbols (two marked records A and B and all
  others), and A is taken in before B.
* The accept bit of the latency proof, the candidate bit of the rules proof and
  the group results of the menu proof are cut to free values. The latency and
  menu proofs follow one tracked event, chosen freely, from its input to its
  output. The latency proof also follows one edge at which no event reached the
  unit, chosen freely, and shows that no decision leaves LATENCY - 56 edges
  later.
* The apb proof reads the rate counters, the event and error counters and the
  spy buffer as black boxes with free outputs. Spy responses arrive two edges
  after their request, table responses two edges after theirs, swap refusals
  come only with a swap command and commits only during a run. The master
  holds PADDR, PWRITE and PPROT through a transfer and PWDATA and PSTRB through
  a write only, so PWDATA is free at every clock of a read.
* LATENCY and the rule registers are run constants and are held for the whole
  trace.
* Records reach the readout at least three clocks apart and events reach
  gv_final and gv_menu at least eight apart. The swap harness holds at most four
  events in flight and decides them in marker order.
* The align proof drives lane 0 with any words, valid bits and start bits, and
  markers, RUN_EN and reset at any edge, since the unit itself drops markers
  closer than 8 clocks. The other lanes are idle. A lane reads only the
  event entries, which no lane drives, and the lanes differ only in their lane
  number, so lane 0 stands for every lane.

The proofs by induction carry auxiliary assertions that tie the unit's pointers,
counts and stored words to the harness's own bookkeeping. They are checked as
properties too. In the latency proof the write pointer less the read pointer
is the count, and every held entry that k later events have followed obeys the
following:

* Its wait to its due edge is less than LATENCY - 56.
* It waits at least 8 edges longer than the entry ahead of it.
* Its wait is at most LATENCY - 56 - 8(k + 1), plus the edges that the next
  event must still wait after the last one. This also bounds the count.

None of them counts the events in flight, because matching such a count against
the held entries needs a pigeonhole argument that the solvers do not finish.
The rules proof keeps the number of accepts among the first k history bits as a
register for every k, tied to the history one bit at a time, so that no step
compares two long chains of additions.

4.3 The frame store bound
-------------------------

Each lane stores frames in four slots. A slot is taken by the frame in
progress, by a frame awaiting its verdict, by a frame held for an event, and for
one edge after a read releases it. A start word in mid-frame reuses the slot of
the frame that it truncates, and a frame awaiting a discard verdict leaves its
slot free for a start word at the verdict edge. The align.prove task shows that
a start word with no frame in progress finds at most three slots taken, so a
free slot is always found. It assumes nothing of the lane traffic, and the
markers are limited only by the unit's own 8-clock spacing rule. Interface
section 5.1 therefore has no rule for a full store, and the RTL has no logic
for one.

The induction closes at depth 3 with the auxiliary assertions below, which
follow the argument of the design notes (section 3.1).

* Valid events sit in the ring from the oldest to the newest, each at least 8
  edges older than the next, and the marker spacing count matches the age of
  the newest event.
* The open, last and read flags of an event and the age order match its age.
* An event opened no later than the start of the frame in progress is older
  than the frame's word count.
* A verdict that holds a frame names one event, of age 9 or more, that holds no
  frame yet. An event that holds a frame is of age 10 or more.
* At most one slot is done, and while one is, no event is older than 18.

With four slots the bound of three is tight, since align.cover reaches a start
word that finds three slots taken (at step 26). With FRAME_SLOTS set to 3 in a
copy of the package, the bounded check fails at the same step on the store
bound, so the harness can see a full store.

4.4 Simulation of the same properties
-------------------------------------

Each proved property is also checked in simulation by ``make test``, with
assertions on, in the units below.

==========  ===================================================================
Job         Concurrent assertions and models in simulation
==========  ===================================================================
readout     ``gv_readout`` a_held_range, a_no_underflow, a_read_written,
            a_words_range, a_queue_room, a_order, a_last_on_beat2,
            a_shadow_count, a_tvalid_held, a_tdata_stable, a_idle_zero,
            a_busy_set, a_busy_clear, a_present_bound, and the readout
            testbench's record model
swap        ``gv_swap`` a_unarmed_bank, a_commit_ends_arm, a_arm_taken,
            a_cancel_taken, a_refused_kept, a_last_position_in_flight,
            a_last_position_newest, and the
            swap testbench's model of the swap rules
latency     ``gv_final`` a_line_overflow, a_line_underflow, a_line_due,
            a_line_order, a_one_decision, a_decision_spacing, a_decision_zero, and the
            top-level harness, which checks every decision at its clock
rules       ``gv_final`` a_rule_settled, a_rule_count, a_rule_window,
            a_rule_flag, and the rule checker of every top-level test
menu        ``gv_menu_feat_cut`` a_pend_overflow, a_pend_underflow, a_pend_age,
            a_hold_length, and the menu testbench's cut model
align       ``gv_lane_rx`` a_fill_count, a_fill_slots, a_fill_owned,
            a_done_once, a_store_room, a_alloc_free, a_reuse_fill,
            a_held_owned, a_held_once, a_held_alive
apb         ``gv_csr`` a_rdata_zero, a_read_err_is_slverr,
            a_refused_writes_nothing, a_refused_keeps_state,
            a_swap_refuse_with_cmd, and the csr testbench's refusal checks
node        ``gv_tree_node`` a_right, in the node sweep (section 4.5) and in
            every test that builds a tree lane
==========  ===================================================================

4.5 Node compare
----------------

The combine stage of ``gv_tree_node`` adds ten rows of NODE_SUM_W (26) bits
modulo 2\ :sup:`26`: four radix-4 Booth rows of each weight times its key, the
inverted threshold and a bias. Five levels of 3:2 compressors reduce them to
two rows (``save_sum`` and ``save_carry``), and a generate and propagate prefix
gives bit 25 of their sum. The unit goes right when that bit is clear, unless
the default is taken. A single proof of the direction against wa * ka + wb * kb
>= threshold did not finish in 300 s with any engine, because the solver must
match the Booth rows against a plain multiply.

The compare is therefore proved as the lemmas below, one task of the node job
each. The harness reads the unit's own registers and rows by hierarchical name,
so the RTL is proved as written. The unit has no reset, and the harness drives
every input freely at every edge. A task asserts its own lemma and removes the
others. Except for a_capture, each lemma is a statement about the registered
values, proved for any register contents and so at every clock. A cut signal
takes any value, so a lemma proved with a cut holds whatever drives it.

The lemmas use the following symbols, for weight x (a or b) as registered.
Row sums are modulo 2\ :sup:`26`.

==========  =================================================================
Symbol      Meaning
==========  =================================================================
w, k        Weight (signed 8-bit) and key (unsigned 16-bit) of the feature
n(j)        w[2j + 1], the negate bit of Booth digit j, with n(-1) = 0
d(j)        w[2j - 1] + w[2j] - 2 w[2j + 1], Booth digit j, with w[-1] = 0
O           2\ :sup:`17` + 2\ :sup:`19` + 2\ :sup:`21` + 2\ :sup:`23`, the
            offsets that stand for the sign extension of the four rows
t           2\ :sup:`6` when w is negative, else 0
P           w * k, exact
S(v)        Sum of the rows of level v, v = 0 to 5, with S(5) = save_sum +
            save_carry
==========  =================================================================

Each task, its lemma and its cut signals are listed below.

==========  ===============================================================  ========================
Task        Lemma                                                            Cut
==========  ===============================================================  ========================
rows        a_digit: row j of weight x equals (2\ :sup:`17` + d(j) k -       none
            n(j)) 4\ :sup:`j` + n(j - 1) 4\ :sup:`j-1`, for j = 0 to 3 and
            both weights. a_digit_sum: d(0) + 4 d(1) + 16 d(2) + 64 d(3) =
            w.
range       a_range: both products lie in -128 * 65535 to 127 * 65535.       none
bias        a_bias: the threshold row plus the bias row equals t(a) + t(b)   none
            less threshold and 2 O.
operands    a_operands: S(0), added in row order, equals the sum of the      every row
            four rows of weight a, the four of weight b and the threshold
            and bias rows, added in that grouping.
level0 to   a_level: S(v) = S(v + 1).                                        the inputs of level v's
level4                                                                       compressors
prefix      a_prefix: ``sum_negative`` is bit 25 of S(5).                    save_sum, save_carry
compare     a_compare: o_right = take_dflt_r ? dflt_right_r : (P(a) + P(b)   every row,
            >= threshold), given every lemma above and a_booth as            ``sum_negative``, both
            assumptions.                                                     products
capture     a_capture: one clock after an edge with i_en, the registers      none
            hold that edge's weights, keys, threshold and dflt, and
            take_dflt_r holds whether a feature with a non-zero weight was
            invalid.
==========  ===============================================================  ========================

In the compare task the solver joins the lemmas. Every row, the sign and both
products are free there, so it uses only what the other lemmas state: S(0)
equals P(a) + P(b) - threshold modulo 2\ :sup:`26` by a_booth, a_bias and
a_operands, and S(5) equals S(0) by the five levels. By a_range that difference
lies in -33,554,175 to 33,423,106, inside the 26-bit signed range, so bit 25 of
S(5) is its sign, and a_prefix makes ``sum_negative`` that bit.

Three steps are an argument on paper, not a solver result.

* a_booth states that the four rows of weight x sum to P + O - t. It follows
  from a_digit and a_digit_sum: the n(j - 1) terms cancel every n(j) but the top
  one, which is t, and the digit terms sum to k (d(0) + 4 d(1) + 16 d(2) +
  64 d(3)) = k w. No solver proved a_booth itself. Bitwuzla ran 600 s and
  yices 120 s on it without a result, and a case split over the 256 weights in
  one task ran past 300 s with yices and past 150 s with bitwuzla. The compare
  task assumes it.
* Using proved lemmas as assumptions in the compare task is sound because each
  was proved in its own task for any value of its cut signals, and none of
  those tasks assumes another lemma.
* a_capture and a_compare together give the rule of interface section 8.1 at
  the port: one clock after an edge with i_en, o_right is the direction of
  that edge's node and features. This is a substitution of equal values. A
  task that asserted it directly did not finish in 200 s, because the solver
  must match two multiplies of equal operands.

The levels use abc pdr, which decided them faster than smtbmc with yices
(level 0 in 45 s against 63 s on one core). Bitwuzla and z3 did not decide level
0 within two minutes. The other tasks use smtbmc with yices. Every task has a
time-out of 120 s, and one that runs out fails the target. Each fault of the
following list, made one at a time in a copy of the unit, failed the task named
with it: a wrong Booth digit (rows), a wrong carry term (level1), a wrong
prefix span (prefix), the sign of weight b left out of the bias (bias), the
threshold row without its sign bit (bias), a default rule on the wrong weight
(capture) and an inverted sign (compare).

``make formal`` also keeps the exhaustive sweep in simulation that came before
the proofs, because it drives the unit through its ports only and so covers
the three steps above. ``dv/formal/node/tb_tree_node.sv`` is built with
Verilator and run on a fixed seed. Every pair of weights (65,536) meets 134
cases:

* each of the 16 pairs of the keys 0, 1, 65534 and 65535 and four random key
  pairs, with the threshold one below, at and one above the exact sum, at one
  of the limits (-16777216, 16777215, -16776960, 16645890, the values next to
  them, 0, 1 and -1) and at random;
* the same key pairs with a random threshold and every zero-weight feature
  invalid;
* both keys at 65535 with each of the limits above;
* random keys with either feature or both invalid, at a random threshold or at
  the sum.

About one clock in sixteen carries random inputs without a select, which the
unit must not take. The expected direction is computed in 32-bit arithmetic,
and the first difference fails the run. The target fails unless the last line
reads TEST PASSED and the sweep has met a sum equal to a limit threshold, a used
invalid feature and an unused invalid one. A copy of a plain implementation
with each of four faults (a 25-bit difference, the default taken for an unused
invalid feature, a strict compare, a wrong key bit) fails the sweep within its
first 200 clocks.

5. Netlist simulation
=====================

``make gls`` simulates the netlists that the synthesis step of the ASAP7 flow
writes with the settings of ``make synth``. It runs outside CI, because one pass
takes over an hour on a loaded machine.

Each unit listed in ``dv/gls/units.txt`` is synthesized alone, with the
parameters that its testbench gives it, and runs under its own testbench in
Verilator from random initial state on the first seed of the testbench. The
cells are the platform's models, except the flops, whose library models are UDP
tables that Verilator does not read (``dv/gls/asap7_flops.v`` and the flow's own
flop models stand in for them). The macros are the models of ``rtl/asap7``.
Modules of a testbench that are not listed run from their RTL. A testbench that
instantiates one module with several parameter sets gets one netlist per set.

The netlists listed in ``dv/gls/reset.txt`` are also simulated in Icarus with
the library's own flop models, which start at x. Every input except the clock
is held at zero, reset is held low for 2 clocks, and the listed control outputs
must be known at the end of reset and at every one of the 64 clocks after it.
The units are checked with the parameters of the 8-lane build.

The whole 8-lane netlist of ``make synth`` runs one top-level test in Icarus
(section 5.1). This test fails while that netlist does not exist.

A netlist that does not synthesize, build or pass is a failure of ``make gls``.
Build time and peak memory of every step go to ``build/gls/summary.txt``.

5.1 Top-level test
------------------

The top-level test runs the ``gls`` scenario of the C++ harness
(``dv/gls/top_test.txt``) on the 8-lane netlist, with the library's own flop
models, which start at x. Reset is held low for 2 clocks. Both banks are
loaded and the run constants written over APB, with LATENCY at its minimum of
58, the run is enabled, and 210 events follow at one every 8 clocks on all
eight lanes. Both banks hold oblique ensembles of depth six, bank 0 one with an
even share of axis and oblique nodes and bank 1 one of oblique nodes only, and
the harness evaluates every event again from the tables of its bank
(``+nodes=mixed``). About one event in ten has a CRC error or a late frame on
one lane, and a late frame takes the place of the frames it overlaps, so its
lane is on time again after it. The DAQ sink takes beats at random, and a swap
is armed a few tags ahead of the newest event under traffic.

The harness cannot drive the netlist itself, because Verilator needs 20 to 32
kB per cell (section 5.2). It runs the scenario on the 8-lane RTL instead and,
with ``+trace=DIR``, writes a trace: the inputs of every reset and traffic edge,
the host transfers with the response that the model expects, and every
decision and DAQ record that the model expects. No value in the trace is read
from the design. ``dv/gls/tb_gls_top.sv`` reads the trace and drives the netlist
edge by edge. It runs the APB handshake itself, so its stimulus never follows
the design's responses. A register access must complete with no wait state (one
for a SWAP_CTRL write) and a table access with one to four, and PSLVERR and the
read data are compared with the model's under its mask. The testbench checks
the decision port at every edge against the model's valid, accept and tag,
every DAQ beat at its handshake, o_daq_busy at every edge, the presentation
bound of a record written into an empty FIFO, data held while stalled and zero
while not valid, and that every control output is known from the edge after
the first edge of reset on. It stops at the first mismatch, and its cycle
watchdog fails the test. The same testbench runs on the RTL in Verilator first,
so a fault of the trace or the testbench shows before the netlist is built.

Loading both banks over APB takes about 126,300 clocks in the harness, and 18,432 of
its 21,173 table transfers go to the SRAM macros (tree levels 3 to 5 and the leaf
rows). At the speed of Icarus on this netlist (section 5.3) that alone would
take many hours, so the testbench preloads the 208 tree-level and leaf macro
models of both banks and writes only the flop tables over APB (2,584 words:
levels 0 to 2, the class numbers and the model-wide tables of both banks). It
collects the images itself from the configuration writes of the trace, each
for the bank that is inactive at the write, merges every node word into its
sibling pair as the lane tables store it, and leaves those writes out of the
configuration. The macros are loaded when the configuration ends, because the
lane tables can write a RAM in the clocks before their request state is reset.
A configuration that reads a preloaded table or writes SWAP_CTRL fails the
test, because the preload cannot follow it. The macros of one lane and bank are
listed below.

=============  =========  ======================  ======
Table          Array      Macro                   Macros
=============  =========  ======================  ======
Level 3 pairs  32 x 116   3 64x21, 64x25, 64x28   5
Level 4 pairs  64 x 116   3 64x21, 64x25, 64x28   5
Level 5 pairs  128 x 116  128x64                  2
Leaf rows      256 x 32   256x32                  1
=============  =========  ======================  ======

``dv/scripts/gls.py`` finds the macros by their instance names, in the netlist
as in the RTL, and fails when they do not tile every table of every lane and
bank. The configuration then takes 15,736 clocks on the RTL bench and the
whole test 17,735 (release 1.2, twelve lanes and the four-beat record, replayed
on the 8-lane RTL only). Release 1.1 took 15,544 and 17,477, and the test of release 1.0 (LATENCY 57, axis ensembles, one
word per node and 80 macros) took 10,168 and 12,100. Edges of the traffic part
count from its first edge, so a shorter configuration moves no expected edge.
Nothing that the test observes depends on absolute time, because BOUNDARY stays
0. ``make gls T=top_rtl`` stops after the trace and the RTL bench, and needs no
netlist.

``make gls T=top_mutant`` and ``make gls T=top_mutant_raw`` run the same test
on copies of the netlist with one fault each, an inverter on the D pin of one
flop. The first is the flop that holds the accept of latency line entry 0 in
``gv_final`` (``line_accept_r[0]``), which the first event passes through. The
second is trigger bit 5 of ``gv_menu_trig`` (``raw_r``, named ``o_raw[5]`` in
the netlist), which the first DAQ record carries. Each copy must stop on a mismatch at an earlier edge than the
end of the run without the fault. A copy can run beside that run from another
build folder (``gls.py --clean-log``), and then waits until that run has passed
the edge of its mismatch.

5.2 Scope
---------

The C++ harness does not run on the whole 8-lane netlist (1,041,372 cells),
because its Verilator build does not fit the machine. The table below gives
what the Verilator builds of the unit netlists took in Verilator itself, before
the C++ compiler runs.

==================  ========  ==============  =============  ===============
Build               Cells     Verilator (MB)  C++ code (MB)  Conversion (s)
==================  ========  ==============  =============  ===============
readout             2,054     90              1.1            4
final               26,211    554             19.3           78
sort                35,174    1,161           39.4           130
score (4 netlists)  41,794    1,047           59.2           202
menu                81,363    1,718           63.8           578
==================  ========  ==============  =============  ===============

At 20 to 32 kB per cell the 8-lane block would need 21 to 33 GB in Verilator
before 1 to 2 GB of C++ is compiled, against the 12 GB that one build may take
here, and the conversion time grows faster than the cell count.

The tests below run in part or not at all on netlists, for the reasons given.

============  =================================================================
Test          Reason
============  =================================================================
pair          ``gv_pair`` has 234,295 cells, about 5 GB in Verilator
feat          The testbench needs ``gv_feat`` with ``gv_pair`` (about 280,000
              cells) beside the build without it
tree          ``gv_model_bank`` at 8 lanes has about 247,000 cells with its lane
              tables. With the bank from its RTL, the twelve lanes of the
              testbench (about 365,000 cells) took 6 GB in Verilator and were
              stopped after 11 minutes
swap          ``gv_model_bank`` runs from its RTL, beside the netlists of
              ``gv_csr`` and ``gv_link_align``
csr, rate     The testbenches force internal counters that a netlist does not
              keep
delay, ram    These test the RTL wrappers only
ram_asap7     This tests the RAM wrappers on the macro simulation models
============  =================================================================

The Icarus check leaves out ``gv_pair`` and ``gv_model_bank`` alone, whose
netlists are predicted at about 2.5 GB each in Icarus (about 10 kB per cell),
and checks ``gv_feat`` in the build without the pairwise unit. Both are inside
the top-level test.

5.3 Results
-----------

Times are wall-clock on a machine shared with other builds, and memory is
that of the largest single process. The final netlist was built with the
compiler's default ``-Os``, the others at ``-O0``.

The unit testbenches on netlists gave the results below.

============  =========  ==========  ===========  ========  ==============================
Test          Cells      Build (s)   Build (MB)   Run (s)   Result
============  =========  ==========  ===========  ========  ==============================
final         26,211     676         554          36        pass, seed 1
readout       2,054      65          291          9         pass, seed 1
menu          81,363     922         1,718        781       pass, seed 1
score         41,794     445         1,047        92        pass, seed 1
sort          35,174     320         1,161        133       pass, seed 1
link_align    67,931     750         1,264        62        pass, seed 1
spy           54,171     336         1,012        20        pass, seed 1
swap                                                        not run yet
============  =========  ==========  ===========  ========  ==============================

The reset checks in Icarus gave the results below.

====================================  =========  =============  ==============  ========  ========
Netlist                               Cells      Compile (s)    Compile (MB)    Run (s)   Result
====================================  =========  =============  ==============  ========  ========
gv_final                              26,211     11             283             6         pass
gv_readout                            2,054      1              42              0         pass
gv_menu                               81,363     104            827             18        pass
gv_score (8 lanes)                    6,302      2              91              2         pass
gv_unpack                             7,313      4              93              2         pass
gv_sort                               27,861     9              340             8         pass
gv_feat (no pairwise unit)            26,927     250            246             11        pass
gv_link_align                         67,931     20             707             17        pass
gv_tree_lane                          30,429     30             298             6         pass
gv_csr (8 lanes)                      54,176     16             553             17        pass
gv_top (8 lanes)                      1,041,372  689            10,252          144       pass
====================================  =========  =============  ==============  ========  ========

The first four top-level runs below are of release 1.0 and its test, and the
fifth is of release 1.1.

The top-level test has run three times on the 8-lane netlist of release 1.0
and has not passed. The first run, on a loaded machine, was stopped after 45
minutes. The second, on the netlist of the RTL before the version constant of
release 1.0 (1,016,876 cells), matched every APB response of the 10,168-clock
configuration and every decision up to the first record, and stopped at edge
10,249 on the first DAQ record (event 0), whose raw trigger bits held x in 11
of their 16 hex digits. A run with every net of ``gv_top`` dumped from the end
of the configuration found bit 7 of the class-1 sum of tree lane 3 and bit 17
of tree lane 5 x through event 0. In the netlist of lane 3, the next value of
bit 7 is (s AND t0) OR NOT(s OR h) of the old bit s, where t0 marks tree 0 and
h a hold. That is 1 for any known s at tree 0, but x for an x. The class sums
are now reset (design review record, row 25).

The third run, on the netlist of the RTL as it stands (1,016,745 cells),
matched the configuration, every decision up to edge 10,260 and the whole
first record, and stopped at edge 10,260 on beat 1 of the second record (event
1), whose 64 prescaled bits held x in 4 of their 16 hex digits. The Icarus
build took 255 s and 10.1 GB, and the run 52 min 41 s and 3.6 GB, beside
layouts and a CI run. A second run of the same netlist dumped ``gv_top``'s own
nets, ``gv_final`` and ``gv_readout`` from the end of the configuration. In
``gv_final``, 27 of the 1,024 prescale counter bits (``fire_pos_r``, now ``fire_position_r``) were
already x before the first event, although they are reset, and every cell
input in the fan-in of the failing counter bits was known at event 1 except
those counters. Before the first event reaches ``gv_final``, the bank and
run-start fields of its event input are x, because the side-band delay line
and the stage registers of ``gv_score`` and ``gv_menu_score_cut`` reset only the
valid bit of the event information. The counters hold while that bit is low,
but synthesis merged the hold select into the next-state gates, where the x
fields do not cancel. Resetting the event information on its way to
``gv_final`` is the likely fix. It has not been made or synthesized.

The check with the fault of ``T=top_mutant`` ran on the same netlist (build
179 s and 10.1 GB, run 51 min 10 s and 3.5 GB) and stopped at the same
mismatch. Entry 2 of the latency line is first written by the third event,
whose decision comes after edge 10,260, so the check does not show that the
test catches a decision fault. ``make gls`` counts the fault as caught only
when its first mismatch comes before that of the netlist without it.

The dump did not show why the counters stayed x with their reset. ``gv_final``
was then synthesized alone with the settings of ``make synth`` and reset from x
in Icarus with every input known (bank and run start 0, prescales loaded). 9
of its 1,024 counter bits stayed x through reset and after it, because the
synchronous reset and the hold were merged into next-state gates that read the
old bit on two paths. With every active-low reset mapped as a library gate in
front of its flop (``syn/cells_dff.v``), no counter bit stayed x, also with
bank, run start and prescales x until the first event. The event fields that
select state are now reset as well (design notes, section 6).

The fourth run is on the 8-lane netlist of the RTL with those resets, with
every synchronous reset mapped as a gate (1,022,318 cells). Its Icarus build
took 375.8 s and 10.4 GB. It matched every APB response of the configuration,
which ended at edge 10,168, and ran on into the traffic with no mismatch
printed 26 minutes later, and was stopped after about an hour of traffic,
before its end. Of the two fault checks on the same netlist
(``T=top_mutant`` and ``T=top_mutant_raw``, the first built in 403.5 s and
10.4 GB), the first stopped at edge 10,247, which was not conclusive,
and the second did not finish. That netlist missed setup before placement
(``make synth``), and the netlist with active-high
clears left in the logic that ABC maps (1,026,351 cells) has not been
simulated.

The fifth run is on the 8-lane netlist of release 1.1 (1,555,741 cells), with
every reset gate behind its own kept buffer, and passed. Its configuration
ended at edge 15,544, and every decision and DAQ record of the 210 events
matched up to the end of the test at edge 17,477. The Icarus build took
315.5 s and 15.4 GB, and the run 2 h 12 min 49 s and 5.2 GB. The two fault
copies ran beside it on the same netlist. ``T=top_mutant`` inverts the D pin
of ``line_accept_r[0]`` in ``gv_final`` and failed at edge 15,624, where the
first event's decision came out rejected. ``T=top_mutant_raw`` inverts the D
pin of trigger bit 5 in ``gv_menu_trig`` and failed at edge 15,627, on beat 0
of the first DAQ record. Each build took about 15.4 GB, so the builds ran one
at a time, and each run 5.2 GB.

No unit netlist has failed its testbench or its reset check. The final, menu,
score, sort and link_align runs predate the change of the RAM models to random
read data after an idle clock, which none of these units instantiates. The swap
test has not been run, because its netlists (about 120,000 cells) need more
memory than was free beside the other builds.

6. Coverage
===========

6.1 Method
----------

``make coverage`` builds every unit testbench except the tree testbench with
Verilator line, branch, toggle and user coverage, and the tree testbench and the
top-level harness of both builds with line, branch and user coverage, because
toggle points make every run over the tree lanes several times slower. It runs
exactly the tests
of ``make test`` with the same pass rules: random initial state, assertions on,
TEST PASSED on the last line, and the run time-out. Each run writes its own data
file, and the data of every unit and top-level run is merged with
``verilator_coverage --write``. ``dv/scripts/coverage_report.py`` then reads the
merged file and prints, for each RTL file, its line and branch points and its
toggle points, followed by the points that no test reaches, the ports and
registers with bits that never toggle, and every cover point with its hit count.
``make ci`` runs ``make coverage`` in place of ``make test``.

The check fails when any test fails, when the data file is missing or holds a line
that cannot be parsed, when a module file of the RTL file list has no points, when
a cover point has no hit or a required cover point is missing from the data, or
when an RTL file is below 90% of its line and branch points and not every point
it misses is listed in ``dv/coverage/exclusions.txt``. Each exclusion gives its
reason, which is either a build option that leaves the code out or the proof that
it cannot be reached. Toggle coverage is reported and not gated. The unit
configurations and top-level tests of the 12-lane input run in ``make coverage``
as in ``make test``, so the lines that only that build reaches count toward the
90% of their file.

Verilator counts a line point for each block of statements and a branch point
for each arm of an if, a case item and a conditional operator, so the line
figures include branches. Every point is counted once over all instances,
parameter sets and builds. Verilator places no points in packages, so the
package functions (the CRC, the record beats and the key helpers) are measured
only through the tests of their callers. In the top-level harness the
constructors that register the points are compiled without optimization and the
evaluation at -O1, because the harness build otherwise takes several times
longer. At -O1 the default harness built in a quarter less processor time than
at -O2, and three of its tests ran 5 to 12 % faster with the same coverage
data.

6.2 Results per file
--------------------

The figures below were measured by the ``make coverage`` run of one complete
``make ci`` of a clean checkout, in which all 114 unit and top-level runs
passed and all 117 cover points were hit. That run came before the track
lanes and the 12-lane input (section 7). Line % counts excluded points as
missed. The default build's harness collects line and cover points only,
because toggle points make its runs about three times slower, so the toggle
figures of the units under ``gv_top`` come from the unit testbenches and the
minimum build's top-level runs. The four SRAM macro models are shells around
``gv_fakeram_1rw_model``, which holds their points.

=============================  ===========  ======  ========  ===============  ========
File                           Line points  Line %  Excluded    Toggle points  Toggle %
=============================  ===========  ======  ========  ===============  ========
asap7/fakeram7_256x32.sv             0 / 0   100.0         0        150 / 150     100.0
asap7/fakeram7_64x25.sv              0 / 0   100.0         0        116 / 118      98.3
asap7/fakeregfile_128x64.sv          6 / 6   100.0         0        356 / 420      84.8
asap7/fakeregfile_64x64.sv           6 / 6   100.0         0        352 / 416      84.6
asap7/gv_fakeram_1rw_model.sv        6 / 6   100.0         0        150 / 150     100.0
common/gv_delay.sv                   6 / 6   100.0         0        374 / 374     100.0
common/gv_ram_1r1w.sv              11 / 11   100.0         0      1406 / 1406     100.0
common/gv_ram_1rw.sv               14 / 14   100.0         0        678 / 710      95.5
gv_csr.sv                        129 / 129   100.0         0      3130 / 3340      93.7
gv_csr_counters.sv                 15 / 15   100.0         0      1090 / 1090     100.0
gv_csr_decode.sv                   42 / 42   100.0         0        362 / 362     100.0
gv_feat.sv                         29 / 29   100.0         0        967 / 986      98.1
gv_final.sv                        72 / 72   100.0         0      8015 / 8040      99.7
gv_lane_rx.sv                      75 / 75   100.0         0      1274 / 1280      99.5
gv_lane_tables.sv                  35 / 35   100.0         0      1768 / 1794      98.6
gv_link_align.sv                     3 / 3   100.0         0        564 / 564     100.0
gv_link_events.sv                  41 / 41   100.0         0        906 / 906     100.0
gv_mass_term.sv                    15 / 16    93.8         1        572 / 604      94.7
gv_menu.sv                           0 / 0   100.0         0      1084 / 1084     100.0
gv_menu_feat_cut.sv                24 / 24   100.0         0      1584 / 1584     100.0
gv_menu_score_cut.sv                 9 / 9   100.0         0    11646 / 11646     100.0
gv_menu_trig.sv                      5 / 5   100.0         0    17160 / 17160     100.0
gv_model_bank.sv                     9 / 9   100.0         0      5244 / 5376      97.5
gv_model_bank_tables.sv            40 / 40   100.0         0       996 / 1026      97.1
gv_model_bank_window.sv            30 / 30   100.0         0      5572 / 5604      99.4
gv_pair.sv                           0 / 0   100.0         0      1938 / 1938     100.0
gv_pair_entry.sv                   19 / 19   100.0         0        392 / 408      96.1
gv_pair_mass.sv                    29 / 29   100.0         0        780 / 780     100.0
gv_rate.sv                         16 / 16   100.0         0        728 / 728     100.0
gv_readout.sv                      50 / 50   100.0         0      1670 / 1670     100.0
gv_score.sv                        14 / 21    66.7         7    63780 / 64674      98.6
gv_sort.sv                         23 / 40    57.5        17    24818 / 25306      98.1
gv_spy.sv                          59 / 59   100.0         0        752 / 752     100.0
gv_swap.sv                         35 / 35   100.0         0        478 / 478     100.0
gv_top.sv                            2 / 2   100.0         0      3750 / 4068      92.2
gv_tree_lane.sv                    46 / 46   100.0         0      1822 / 1842      98.9
gv_unpack.sv                       13 / 22    59.1         9      7494 / 7494     100.0
Total                            928 / 962    96.5        34  173918 / 176328      98.6
=============================  ===========  ======  ========  ===============  ========

6.3 Lines that no test reaches
------------------------------

The line and branch points that no test reaches are listed below, each with the
reason it is excluded. Every one is also in ``dv/coverage/exclusions.txt``.

=============================  ==============================================================
Points                         Reason
=============================  ==============================================================
gv_sort.sv 28 to 58            Constant functions group_size, group_base, group_lead and
                               group_lead0. They are called only in localparam declarations
                               of the generate blocks, which are evaluated at elaboration.
gv_score.sv 33                 Constant function total_width, called only for TOTAL_W
gv_tree_node.sv 31 to 34       Constant function sum_bias, called only for SUM_BIAS
gv_ram_1rw.sv 40 to 65         Constant function pick_shape, called only for SHAPE
gv_unpack.sv 19 to 23          Constant function slot_type, called only for the genvar
                               localparam SLOT_TYPE
gv_mass_term.sv 28             Segment guard. In the sinh instance the 7-bit segment number
                               is always below SEGMENTS = 128. In the sin instance the argument
                               is the wrapped delta-phi, at most 2048 LSB, so the segment
                               number is at most 64, below SEGMENTS = 65. The equivalence proof
                               of mutant M31 shows the same bound.
=============================  ==============================================================

The carry-save plan of ``gv_score`` and ``gv_tree_node`` is a set of
functions of ``gv_pkg``, in which Verilator places no points. Every other line
and branch point of the RTL is reached.

6.4 Signals that never toggle
-----------------------------

The ports and registers with bits that did not both rise and fall in the runs of
6.2 are listed below. Bits of the same signal are summed over its instances and
parameter sets. The node read addresses are declared at the width of the deepest
level, so the upper bits of the shallow levels are constant zero. The reset
input starts low and rises once, and falls again only in the reset tests, which
run in the default build. The other signals are under ``gv_top``, whose toggle
points come from the minimum build's runs only. That build scores a single class
and has no pairwise entries, which is the expected cause for the class numbers
and class enables, some tree base address bits and three DAQ data bits. This
was not checked bit by bit.

====================  ============================  ================
Unit                  Signal                        Bits not toggled
====================  ============================  ================
gv_lane_tables        i_rd_addr[][]                 5 of 48
gv_model_bank         i_rd_addr[][][]               21 of 192
gv_model_bank         o_base[][][]                  54 of 192
gv_model_bank         o_class[][][][]               6 of 256
gv_model_bank_tables  base_r[][]                    13 of 96
gv_model_bank_tables  o_base[][]                    13 of 96
gv_model_bank_window  o_host_class_en[]             14 of 32
gv_top                i_rst_n                       1 of 1
gv_top                o_daq_tdata[]                 3 of 128
gv_tree_lane          o_rd_addr[][]                 5 of 48
====================  ============================  ================

6.5 Cover points
----------------

The cover points are ``cover property`` statements in testbench modules under
``dv/cover``, bound into the units with ``bind`` so that the RTL carries none of
them. A point is named by its bound module and its label. Verilator merges the
instances of a generate loop into one point, so points that must be told apart
per lane, rule, beat, class or level are written out one by one. Every point in
``dv/coverage/cover_points.txt`` must be in the data with at least one hit, and
so must every point that the data holds. In the runs of 6.2 every one of the 117 points
is hit. Those runs came before the track lanes, so the points of
``gv_cover_vertex``, the track points of ``gv_cover_tree``, lanes 8 to 11 of
``gv_cover_align`` and beat 3 of ``gv_cover_readout`` were not among them. The
list now holds 212 points.

``gv_cover_dense`` is bound to the aligned read of ``gv_link_align``, and
``gv_cover_spy_page`` to the host port of ``gv_top``, where it follows the page
from the accepted SPY_PAGE and SPY_CTRL writes. Their points and lanes 12 to 15
of ``gv_cover_align`` are reached in the 12-lane input only. They add 25 points
to the list.

``gv_cover_vertex`` is bound to the ports of ``gv_vertex`` only. It works the
selection, bins, windows and arg-max out again from the unit's inputs at the
aligned read and counts a point only where the unit's z_PV, peak and entry 128
valid bit agree eight clocks later.

The cover points are listed below.

================================  ============================================================
Point                             Case
================================  ============================================================
gv_cover_align                    ``c_laneL_absent``, ``_crc``, ``_tag``, ``_skew``: each lane
                                  flag on each lane L (0 to 15) at the aligned read. Lanes 12
                                  to 15 are reached in the 12-lane input only.
gv_cover_lane_rx                  ``c_truncated``, ``c_orphan_word``, ``c_stray_frame``,
                                  ``c_duplicate``: truncated, orphan, stray and duplicate frames
                                  on any lane in a run
gv_cover_lane_rx                  ``c_late_at_limit``: a lane good by a trailer checked at the
                                  last edge before the read. ``c_late_past_limit``: a frame
                                  still arriving at the read, with its trailer one clock later
gv_cover_swap                     ``c_code_not_ahead``, ``_no_marker``, ``_busy``,
                                  ``_not_armed``, ``_bad_cmd``: SWAP_STATUS.CODE taking each
                                  refusal code
gv_cover_swap                     ``c_arm``, ``c_commit``, ``c_cancel`` (by a SWAP_CTRL write),
                                  ``c_run_disable_cancel``, ``c_drain_set``, ``c_drain_clear``
gv_cover_csr                      ``c_table_refused`` (window access while armed or draining)
                                  and ``c_table_served``
gv_cover_csr                      Spy refusals: ``c_spy_read_running``,
                                  ``c_spy_read_word_past`` (words 188 to 255),
                                  ``c_spy_read_gap`` (word 131),
                                  ``c_spy_read_not_held``, ``c_spy_write``,
                                  ``c_spy_ctrl_both``, ``c_spy_ctrl_neither``,
                                  ``c_freeze_not_running``, ``c_release_not_frozen``, and a
                                  served read ``c_spy_read_served``
gv_cover_spy                      ``c_running_full`` (512 entries held while capturing),
                                  ``c_freeze``, ``c_freezing_drain`` (FREEZING for more than
                                  one clock), ``c_frozen_at_once``, ``c_frozen_after_drain``,
                                  ``c_frozen_partial`` (frozen with fewer than 512 entries),
                                  ``c_release``
gv_cover_spy                      ``c_read_record_beat3``, ``c_read_track_flags``,
                                  ``c_read_track_last``: a served read of record beat 3
                                  (words 126 to 129), of word 130 and of word 187
gv_cover_csr                      ``c_lane_track_read``: a counter read of track lanes 8 to
                                  11. ``c_lane_past``: an access to the counters of lanes 12
                                  to 15, served only in the 12-lane input
gv_cover_final                    ``c_prescale_pass_p1``, ``c_prescale_pass_p_above_1``,
                                  ``c_prescale_held_back``: a fire passed at P = 1, passed at
                                  P > 1, and held back at P > 1
gv_cover_final                    ``c_ruleR_stop``: rule R (0 to 3) stopping a candidate.
                                  ``c_rule_stop_w1``, ``c_rule_stop_w256``: a stop by a rule
                                  with W = 1 and with W = 256
gv_cover_final                    ``c_latency_natural``, ``c_latency_max``: a decision at
                                  LATENCY 58 and at 255
gv_cover_readout                  ``c_fifo_full``, ``c_drop``, ``c_busy_set``,
                                  ``c_busy_clear``, and ``c_stall_beatB``: TVALID high with
                                  TREADY low on beat B (0 to 3) of a record
gv_cover_rate                     ``c_boundary``, and ``c_boundary_at_fire``: a boundary edge
                                  that also counts a raw fire
gv_cover_score                    ``c_classC_sum``, ``c_classC_last_tree``: a non-zero lane sum
                                  and a non-zero last-tree leaf of class C (0 to 3).
                                  ``c_saturate_high``, ``c_saturate_low``
gv_cover_tree                     ``c_levelK_default_left``, ``_right``: the default direction
                                  taken at level K (0 to 5), both ways
gv_cover_tree                     ``c_default_invalid_a``, ``_b``: the default taken because
                                  the used feature a (b) is invalid.
                                  ``c_unused_invalid_a``, ``_b``: an invalid feature with
                                  weight 0 ignored. ``c_sum_negative``: a negative sum.
                                  ``c_sum_min``, ``c_sum_max``: the sum at -16,776,960 and
                                  at 16,645,890
gv_cover_tree                     ``c_levelK_oblique_left``, ``_right``: a node with both
                                  weights non-zero going each way at level K (0 to 5)
gv_cover_menu                     ``c_score_ge_pass``, ``_fail``, ``c_score_lt_pass``,
                                  ``_fail``, and the same four for feature cuts
gv_cover_vertex                   ``c_vertex_bin_first``, ``c_vertex_bin_last``: the vertex in
                                  bin 0 and in bin 63
gv_cover_vertex                   ``c_offset_minus``, ``c_offset_zero``, ``c_offset_plus``: the
                                  winning window's offset at -1, 0 and +1
gv_cover_vertex                   ``c_window_tie``: two windows with the largest sum, the lower
                                  taken. ``c_no_usable``: track frames present and no usable
                                  track
gv_cover_vertex                   ``c_reject_present``, ``_type``, ``_stubs``, ``_chi2``: a
                                  track of a good lane that fails only that selection rule.
                                  ``c_reject_lane``: a track frame refused (crc, tag or skew)
                                  in an event with usable tracks on other lanes, because the
                                  tracks of a lane that is not good read as zero
gv_cover_vertex                   ``c_regionR_window``: a usable track whose association is
                                  decided by the window of eta region R (0 to 3)
gv_cover_tree                     ``c_levelK_track_left``, ``_right``: a node with a used and
                                  valid track entry (128 to 143) going each way by its
                                  compare at level K (0 to 5)
gv_cover_dense                    ``c_all_lanes_good``: all 16 lanes good at the aligned read.
                                  ``c_object_lanes_crc``: the CRC flag on every object lane
                                  with every track lane good (standard frames)
gv_cover_dense                    ``c_exchanged_pair``: the CRC flag on exactly two object
                                  lanes and every other lane good. ``c_all_slots_equal_pt``:
                                  all 96 slots present, of their type and of one pT, on good
                                  lanes
gv_cover_spy_page                 ``c_page_select``, ``c_page_refused``: a SPY_PAGE write of
                                  page 1 taken, and one refused. ``c_page1_read``,
                                  ``c_page1_word_past``: a page 1 read served, and one
                                  refused past word 79. ``c_release_on_page1``: a release
                                  with page 1 selected
================================  ============================================================

7. Not covered
==============

Every part of the block is built and has unit and top-level tests. The checks
below are not run by any target, or are run and not met.

* The top-level test on the netlist of release 1.2 or of the 12-lane input.
  ``make gls`` has not been run since the 8-lane netlist of release 1.1
  passed (section 5.3).
* Per-file coverage figures with the track lanes and the 12-lane input. The
  last ``make coverage`` run passed with both (README, Measured results), but
  section 6.2 gives the figures of an earlier run, made before the track lanes
  and the vertex were added.
