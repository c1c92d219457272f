..
   =============================================================================
   design_review.rst : review findings, fixes and covering tests
   =============================================================================

######################
Design review record
######################

1. Findings
===========

The architecture was reviewed by working concrete cases through it: operations
that meet on the same state, full queues, errors and resets in mid-operation, and
the latency and capacity budgets. Every finding below was shown with a failing
case, and the architecture and the interface specification were changed as listed.
A test named in the last column exists in the repository.

Severity is high for a wrong decision, a lost event or an unusable build, medium
for a wrong record or a lasting loss of service on one lane, and low for a budget
that could be missed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Mass squared with a 6-bit exponent. The span from pT 9 and 9 at delta-phi
       1 LSB (about 2^-12.4) to pT 65535 and 65535 at delta-eta 4095 LSB and
       delta-phi pi (about 2^55.1) needs 68 binades, more than 64.
     - high
     - 16-bit code with a 7-bit exponent and a 9-bit mantissa (interface
       section 7.6).
     - Pairwise unit test (``pair``) with both extreme pairs and delta-phi
       across the wrap, and ``make mass``, which compares the codes of more than
       a million pairs with NumPy float64.
   * - 2
     - Swap arm whose access phase completes at the marker edge of the armed tag.
       The check sees the old newest tag and accepts, but the marker was already
       given the old bank, so the swap lands one event late.
     - high
     - First fixed by counting a marker at the completing edge of the arm as
       seen, so that the arm was refused. Replaced by the fix of finding 18:
       the arm is checked against the state registered at its wait-state edge,
       and a marker at the completing edge of an accepted arm takes the armed
       bank, so the event of the armed tag uses the new bank (interface section
       13.2).
     - Top-level tests ``swap_marker`` and ``swap_first``, with the setup,
       wait-state or completing edge of the arm on the marker edge of tags X-1,
       X and X+1. Also the swap unit test ``swap``.
   * - 3
     - A trigger rule window rewritten under traffic (W from 3 to 6) leaves the
       incremental count with a lasting offset.
     - high
     - Rule parameters, LATENCY, BANK_SEL and the veto and accept masks are run
       constants, refused while the run is enabled or an event is in flight
       (interface section 14.3).
     - Top-level test ``runconst``, the register unit test ``csr`` and the unit
       test ``final`` with new rule settings between runs, checked by the
       rule-window assertion of gv_final. The rule windows are also checked at
       the decision port in every top-level test and by the ``rules_*`` tests.
   * - 4
     - Reset under traffic. LATENCY returns to its reset value, markers keep
       events in flight so it can never be rewritten, and the rule history is
       lost.
     - high
     - Reset clears RUN_EN, markers while the run is disabled open no events,
       and the rule history is loaded as full at run enable (interface sections
       3.1, 10.2 and 16).
     - Top-level tests ``reset`` and ``reset_on_decision``, with an APB access, a
       marker and a lane word at the first edge after reset, and the unit test
       ``final`` with reset in mid-window.
   * - 5
     - After power-up bank 0 is active with undefined tables, and arming needs
       markers, so the first events of a run use unloaded tables.
     - high
     - The table window addresses the inactive bank, BANK_SEL is a run constant
       set before the run, and arms are refused before the first event of a run
       (interface sections 13.1 and 13.2).
     - Top-level test ``powerup`` from random initial state.
   * - 6
     - Truncated frames (starts at c, c+2, c+4, c+6) each take a frame store and
       never reach a trailer, so the lane is absent for every later event.
     - medium
     - A start inside a frame ends it as truncated, and a frame in progress holds
       at most one store (interface section 5.1).
     - Alignment unit test ``link_align`` and top-level test ``degraded``.
   * - 7
     - A spy freeze at one event boundary pairs new inputs with old decisions,
       because inputs are captured about 31 clocks before decisions.
     - medium
     - Two-step freeze: input capture stops after the freeze, decision capture
       goes on until the last captured event's record is written (interface
       section 15.2).
     - Spy unit test ``spy`` (freeze at full occupancy, on a marker edge and
       the edge before) and top-level tests ``spy_full_58`` and
       ``spy_full_255``, which compare every word of every held entry with the
       model.
   * - 8
     - A snapshot boundary at the edge of a raw fire loses the fire, and a read of
       64 registers across a boundary mixes periods.
     - medium
     - The counter restarts with that edge's fires, and SNAP_SEQ is read before
       and after (interface section 15.1).
     - Rate unit test ``rate`` (fire and boundary at one edge, SNAP_SEQ read
       around the 64 RATE registers under traffic) and top-level tests
       ``rate_boundary`` and ``rate_boundary_random``.
   * - 9
     - make pnr on the 8-lane default build, about 140,000 cells and 70 macros,
       needs about 40 GB and over five hours of routing.
     - high
     - make pnr lays out the 8-lane build unit by unit from one configuration and
       SDC, and make synth synthesizes and times the whole 32-lane and 8-lane
       builds.
     - make synth (cells per unit of both builds) and make pnr, of which only
       the layout of ``gv_score`` has been run (README, known issues).
   * - 10
     - gv_sort in three stages cannot use a compare-exchange network (at least four
       layers for the maximum of 16), and gv_feat in five stages is tight.
     - low
     - gv_sort compares all pairs and selects by rank. gv_feat may take a sixth
       stage, which would make the natural latency 58.
     - Sort unit test ``sort`` for the three-stage depth, natural latency of 58
       (57 before oblique splits) measured by top-level test ``latency_58``
       with the pairwise unit in its five stages. Slow-corner timing of both units by make synth.

2. Second review
================

A second reading of the plan against the requirements found the cases below.
Each was worked by hand and held for the plan as it stood.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 11
     - An armed swap outlives its run. With no cancel, table writes stay refused
       until reset, and a new run that selects the loaded bank and starts at tag 0
       fires the stale swap (0 - 0x9000 counts as at or after) and falls back to
       the old model.
     - high
     - Disabling the run cancels an armed swap, a swap already draining
       finishes, and SWAP_CTRL has a CANCEL command. SWAP_STATUS reports the
       cancellation (interface section 13.2).
     - Top-level test ``swap_disable``, which disables the run with a swap
       armed, then loads and selects the other bank. Also the swap unit test
       ``swap``.
   * - 12
     - One corrupt marker tag (0x4101 among tags near 0x0100, swap armed for
       0x1000) lands in the "at or after" half range and moves every later event
       to the new bank, thousands of events early.
     - high
     - While armed, each event's bank follows its own tag. The swap commits only
       at two consecutive in-sequence tags at or after the armed tag (interface
       section 13.2).
     - Top-level test ``swap_corrupt``, with one corrupt tag before the armed
       tag. Also the swap unit test ``swap``.
   * - 13
     - Two frames with a correct CRC can carry the same tag on one lane (the
       previous event's frame sent with the wrong tag). Both fit the window, so a
       first-match select scores the event with the other event's objects and no
       flag is raised.
     - high
     - A second matching frame makes the lane not good for the event and raises
       its tag flag (interface section 5.2, rule 3c).
     - Alignment unit test ``link_align``, duplicate-tag scenario.
   * - 14
     - Host table reads during the drain take the one-port SRAM from events that
       still read the old bank, and the event gets a wrong score with no error.
     - high
     - Table reads are refused as well as writes while a swap is armed or
       draining (interface section 13.2).
     - Top-level test ``swap_table``, with table reads and writes during the
       arm and the drain. Also the swap unit test ``swap``.
   * - 15
     - The prescale counter state at a bank change or a run start is undefined,
       and a restart, a greater-or-equal compare and an equality compare all give
       different accepts.
     - medium
     - Counters are cleared before the first event of a run and before an event
       whose bank differs from the previous event's, and a bit passes when the
       count reaches or exceeds P (interface section 10.1).
     - Final unit test ``final`` (run start and bank change in mid-sequence).

3. Review of the remaining units
================================

The swap, readout, rate counter, spy and pairwise units were specified in
detail before their RTL was written, and each designer worked cases through
the text. The case below was found that way and fixed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 16
     - SPY_STATUS placed the number of entries held in bits 10:0, on top of
       FREEZING (bit 0) and FROZEN (bit 1), so a read of 2 entries held looked
       frozen.
     - medium
     - Entries held moved to bits 12:2 (interface section 15.2), and the spy
       window refusal uses FROZEN and entries held as they are at the setup
       edge.
     - Spy unit test ``spy`` and top-level tests ``spy_edges`` and
       ``spy_reset``, which check every SPY_STATUS read.


4. Findings of the closure work
===============================

The cases below were found while the block was brought to its storage plan and
timed at 533 MHz. Each was shown with the failing case in the first column.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - Levels 3 and 4 of the lane tables (64 x 24 and 128 x 24 per bank) fell
       under the RAM wrapper's 4,096-bit threshold and were synthesized as
       9,216 flops per lane, about 295,000 in the 32-lane block, against the
       storage plan.
     - high
     - The wrapper takes a macro by shape, and levels 3 and 4 are held in
       ``fakeram7_64x25`` macros (design notes section 3.4).
     - Tree unit test ``tree`` and every top-level test, which run the ASAP7
       macro models, the RAM unit test ``ram_asap7`` on the macro path, and the
       macro count of ``make synth``.
   * - 18
     - A marker at the completing edge of a SWAP_CTRL arm decided its refusal,
       so ``i_evt_marker`` and ``i_evt_tag`` reached ``o_apb_pslverr`` through
       logic, with only the two port delays around the path.
     - medium
     - A SWAP_CTRL write takes one wait state and is checked against the state
       registered at the wait-state edge. A marker at the completing edge of an
       accepted arm is assigned with the swap armed (interface sections 13.2,
       14.1 and 18).
     - Swap unit test ``swap`` (an arm for X with a marker of tag X-1, X and
       X+1 at its setup, wait-state and completing edges, and as the first
       marker of the run), register unit test ``csr`` (the wait state of every
       SWAP_CTRL write), top-level tests ``swap_marker`` and ``swap_first``,
       the harness check that no event or lane input changes an APB response
       in any test, the proof ``swap.prove`` of ``make formal``, the path check
       of ``make elab`` and the port to port check of ``make synth``.
   * - 19
     - The macro models and the wrappers held read data while the port was
       idle, which the macro library does not promise, so a reader that relied
       on the hold would pass every test and fail in silicon.
     - high
     - In simulation the models and the wrappers return random data after
       every clock without a read. No reader needed a change.
     - Every unit and top-level test, and the RAM unit tests ``ram`` and
       ``ram_asap7``.
   * - 20
     - Hold was timed at the slow corner only before placement, where it
       passes most easily, and port to port paths were not listed.
     - medium
     - ``make synth`` times setup at the slow corner and hold at the fast
       corner, lists every combinational port to port path, and fails on any
       that starts at the marker, the tag or a lane input.
     - ``make synth`` on the 32-lane and 8-lane builds.
   * - 21
     - The write data of the spy input RAM ran from ``stage_r`` flops of
       ``gv_spy`` straight into the data pins of its ``fakeram7_2048x39``
       macros. With an ideal clock the flop gives its output after 47.7 ps and
       the macro needs 50.0 ps of hold, so hold at the fast corner failed by
       2.3 ps on 928 endpoints in both builds.
     - high
     - Both RAM wrappers gate the write data of a macro with its write enable,
       which puts one gate in every such path (design notes section 3.4).
     - RAM unit tests ``ram`` and ``ram_asap7``, tree and spy unit tests and
       the top-level tests for behaviour. ``make synth`` of the 8-lane build
       gives hold slack of +1.5 ps at BC and +2.6 ps at WC with no failing
       endpoint.
   * - 22
     - Outputs of one layout unit ran through logic into another with no
       register between, so neither unit's layout timed the whole path. The
       STRAY and TRUNC pulses went from the CRC and tag check of ``gv_lane_rx``
       to the 32-bit counters of ``gv_csr``. The marker open of the alignment
       fed the swap unit and the lane receivers, the event bank came back
       from the swap unit in the same clock, and the commit, DRAIN, BUSY,
       the run stop (from PWDATA), the table decode and read data, the menu
       cut results and the mass code into copy 0 crossed units the same way.
     - low
     - Each such output is registered or its logic moves into the receiving
       unit (design notes, section 5). STRAY and TRUNC step one edge later
       (interface section 14.2). Every other edge is kept, except that a
       table access takes four wait states instead of three.
     - Unit tests ``link_align``, ``swap``, ``tree``, ``csr``, ``final``,
       ``readout`` and ``pair``, the proofs ``swap.prove`` and
       ``align.prove`` of ``make formal``, the top-level tests of ``make
       test``, and the arrival check of the unit outputs in ``make synth``
       on the 8-lane build, where every unit output arrives within 367.6 ps
       of the 562.8 ps input delay except the listed SWAP_CTRL refusal.
   * - 23
     - ``make pnr`` laid out each unit with 30 % input and output delays, but
       nothing showed that a unit's output reaches the next unit within the
       input delay that unit was laid out with, and the marker rules of
       ``gv_link_align``, the level copies of the pairwise entries and the
       side-band delay lines of ``gv_top`` were in no unit at all.
     - low
     - Every unit output into another unit leaves on a register, at most
       behind a select or an enable gate. ``make synth`` keeps every unit
       instance in the 8-lane netlist and fails on an output that arrives
       later than the input delay, unless it is listed with a reason and the
       slack of its whole path (only the SWAP_CTRL refusal of ``gv_swap``).
       The missing logic is laid out as ``gv_link_events``,
       ``gv_pair_slice``, ``gv_menu_score_trig`` and ``gv_side_band``, and
       the design notes (section 7.3) map every module to its unit.
     - ``make synth`` on the 8-lane build (the arrival check). ``make pnr``
       of ``gv_link_events``, ``gv_side_band`` and ``gv_pair_slice`` meets
       setup and hold with no router DRC violation. ``gv_menu_score_trig``
       has no routed figure (README, known issues).
   * - 24
     - Each laid-out unit counted its port delays from the ideal clock edge
       after its clock tree was built, while its own flops sat 130 to 350 ps
       behind that edge. Every input that goes straight into a flop then
       needed a hold delay as long as the tree: the hold repair of
       ``gv_sort`` and ``gv_unpack`` stopped at the buffer limit with
       -154.8 ps and -107.7 ps left, and the units that passed carried
       hundreds to thousands of hold buffers on their inputs. A neighbouring
       flop in the block sits behind the same clock, so the budget was worse
       than the block for hold and better than it for input setup.
     - low
     - After the clock tree, in the flow and in the routed timing, every port
       delay counts from the clock at the unit's first register clock pin
       (``syn/io_budget.tcl``, design notes, section 5). The assumption that
       no neighbouring flop gets the clock earlier is listed in the README.
     - ``make pnr UNIT=gv_sort`` with the budget met hold after the clock
       tree with 8,135 buffers (it did not finish route). The seven units
       routed before the change, timed again with ``make pnr-sta-<unit>``,
       meet setup and hold at both corners.
   * - 25
     - The top-level test on the 8-lane netlist, started from x, stopped at
       the first DAQ record with x in the raw trigger bits. Bit 7 of the
       class-1 sum of tree lane 3 and bit 17 of tree lane 5 stayed x. The
       next-state gates of bit 7 compute (s AND t0) OR NOT(s OR h) of the old
       bit s, which is 1 for any known s when tree 0 starts a sum, but x for
       an x. The RTL drops the old sum at tree 0, so only a netlist
       simulation from x shows it.
     - low
     - The class sums of ``gv_tree_lane`` are reset (design notes, section
       3.5).
     - ``make gls T=top`` on the netlist of ``make synth`` after the change
       matches the first record and stops later, at the second, on a
       different x (test plan, section 5.3; README, known issues).
   * - 26
     - The same test on the netlist with reset class sums stopped at the
       second DAQ record with x in four hex digits of the prescaled bits. 27
       of the 1,024 prescale counter bits of ``gv_final`` were x before the
       first event, although they are reset. Until the first event arrives,
       the bank and run-start fields of the event information are x, because
       the side-band delay line and the stage registers of ``gv_score`` and
       ``gv_menu_score_cut`` reset only its valid bit, and the counters' hold
       select is merged into next-state gates where those x fields do not
       cancel.
     - low
     - Made with row 27: the bank, run-start and tag fields are reset at
       every register they pass (design notes, section 6).
     - ``make gls T=top`` (test plan, section 5.3).
   * - 27
     - ``gv_final`` synthesized alone with the flow's own flop mapping and
       reset from x in Icarus, with every input known, kept 9 of its 1,024
       prescale counter bits x through reset and after it. Synthesis merged
       the synchronous reset and the hold into the next-state gates, where
       the old counter bit reaches one gate on two paths, so its x does not
       cancel. The x fields of row 26 reach the same counters.
     - low
     - Every active-low synchronous reset is mapped as a library gate in
       front of its flop (``syn/cells_dff.v``). The bank, run-start and tag
       fields of the event are reset at every register they pass, and the
       entering and leaving history bits of the trigger rules are reset
       (design notes, section 6).
     - ``gv_final`` alone with the new mapping keeps no x bit after reset,
       also with bank, run start and prescales x until the first event.
       ``make gls T=top`` on the 8-lane netlist of release 1.1 from
       ``make synth-lanes-8``, with each reset gate behind its own kept
       buffer, passed all 210 events, and its two fault copies failed at
       edges 15,624 and 15,627 (test plan, section 5.3). That netlist meets
       setup and hold before placement.

5. Review of oblique splits
===========================

The plan for oblique splits was reviewed before any design work on it, in the
same way, by a reviewer who had the requirements and the whole plan. The plan
and the interface specification were changed as listed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - Marker at T = 1000. Tree 7's last leaf is ready at 1053, not 1052, but
       the side-band delay lines still meet ``gv_score`` at 1052, so a model
       whose only non-zero leaf is 100 on lane 0 tree 7 scores 0. The spy still
       captures the decision at 1056 and pairs one event's inputs with the
       previous event's decision, and LATENCY still resets to 57, so a
       decision due at 1057 leaves at 1058.
     - high
     - Every edge after the tree lanes comes from one ``gv_pkg`` constant
       (LEAF_AT 53 to NATURAL_LATENCY 58; design notes, section 2).
       Assertions in ``gv_top`` tie every lane result to the event side band
       at ``gv_score`` and each later edge to the open strobe, and one in
       ``gv_spy`` ties every record to the tag and bank of its entry's
       inputs.
     - Top-level tests ``edge_last_tree`` (the only non-zero leaf on tree 7
       of lane 0 and of the last lane), ``latency_58``, ``latency_58_mixed``,
       ``spy_full_58`` and ``spy_full_255``, and ``edge_latency`` and
       ``runconst``, in which a LATENCY write of 57 is refused and 58 taken;
       register unit test ``csr``.
   * - O2
     - The 32-word level-3 pair table matches no macro depth, so it becomes
       3,648 flops per lane and bank, and tiling 112-bit words with 25-bit
       macros takes about 32 macros per lane.
     - medium
     - The RAM wrapper takes the platform's wider shapes and puts a table
       into a deeper macro with its top address bits tied: 22 macros per lane
       (design notes, section 3.4).
     - RAM unit test ``ram_asap7``, which checks each table's planned macro
       shape, rows and columns. The macro and flop counts of ``make synth``
       for both builds have not been taken for this release (README, known
       issues).
   * - O3
     - Gathering a pair word from several host writes: rewriting one node of
       level 3 either never reaches the macro or writes the sibling from stale
       contents after the write has completed, and a reset or an arm in the
       middle loses words.
     - medium
     - Every host write reads the shadow bank's pair, merges its word and
       writes the pair back in the next clock, before the response
       (interface section 14.5). Nothing is gathered.
     - Window unit test ``window`` and the merge phase of the tree unit test
       ``tree``, which rewrite single words of one node of a pair in random
       order at the closest spacing and read back both nodes; top-level test
       ``edge_node_words``, which does the same over APB on every level and
       then runs traffic on that bank.
   * - O4
     - With a 26-bit threshold, wa = wb = 127, both keys 65535 and threshold
       -33,554,432, the difference wraps in 26 bits and the node goes left
       instead of right. With wa = wb = -128 and threshold 33,554,431 it goes
       right instead of left.
     - medium
     - The threshold is 25 bits, which already expresses always-left
       (16,777,215) and always-right (-16,777,216), and the compare is the
       sign of a 26-bit difference, which cannot overflow.
     - ``make formal`` proof of the node compare (tasks node.range and
       node.compare) and its sweep over every weight pair at the key and
       threshold limits (test plan, section 4.5), the tree unit
       test's limit nodes, and top-level test ``physics_oblique`` on the
       corner-value ensemble.

6. Review of track lanes
========================

The plan for track lanes and vertex association was reviewed before any design
work on it, in the same way, by a reviewer who had the requirements and the
whole plan. The plan and the interface specification were changed as listed,
and the covering tests are those of the test plan (sections 2, 3 and 6.5).

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Windows of three bins with the lowest window winning a tie put z_PV one
       bin low. One usable track at z0 = +20 (bin 32) ties windows 31, 32 and
       33, window 31 wins and z_PV is -32, so with an association window of 40
       codes the track is not associated. Every track in one bin b gives bin
       b - 1, ten tracks of weight 100 in bin b and one of weight 5 in bin
       b - 2 give bin b - 1 without a tie, and bin 63 never wins. The model and
       the NumPy evaluation share the rule, so lockstep and agreement pass.
     - high
     - Each window carries the offset of its heaviest bin (the middle bin
       winning a tie, then the lower), the arg-max carries it, and z_PV is the
       centre of the winning window's bin plus the offset (interface section
       7.8).
     - Unit test ``vertex`` of gv_vertex and top-level test
       ``track_vertex_bins``, which check the vertex bin against the generated
       vertex: a single track, every track in bin 0, 1, 32, 62 and 63, and ten
       tracks of weight 100 with one of weight 5 two bins below.
   * - T2
     - A 4-bit lane field at trailer bits 47:44 with the object lanes left as
       they were makes object lane n read as 2n, so object lane 4 reads as
       track lane 8.
     - low
     - The lane field is bits 47:44 and every lane sends its own 4-bit number.
       The specification states the change to the object lanes' trailer
       (interface section 4.1).
     - Alignment unit test ``link_align`` and top-level test
       ``degraded_track``, with frames whose lane field names another lane on
       object and track lanes, and trailers laid out as in release 1.1.
   * - T3
     - With track lanes also left out of the build that leaves out the
       pairwise unit, the spy buffer and multi-class scoring, the build that
       the requirements name (those three left out and nothing else) is never
       linted, tested or elaborated.
     - low
     - The minimum build keeps track lanes. A separate no-track build leaves
       out only the track lanes and is linted, elaborated and runs a short
       top-level test (interface section 2).
     - ``make lint``, ``make elab`` and ``make test`` on the four builds
       (default, 8-lane, minimum and no-track). The no-track build runs the
       top-level test ``physics_notrack``.

7. Review of the vertex units
=============================

The RTL of the vertex units was reviewed before layout against the interface
specification (sections 4, 7.8, 7.9, 12.1, 14, 15.2 and 17) and the cycle plan
of gv_vertex in the design notes (section 3.12). Every line of gv_vertex,
gv_vertex_select, gv_vertex_hist, gv_vertex_csa, gv_vertex_peak,
gv_vertex_assoc and gv_vertex_pkg was read, with the track types and the z0
bin, bin centre, key and carry-save depth functions of gv_pkg. The release 1.2
changes around the unit were read in gv_link_align and gv_lane_rx (lanes 8 to
11) and gv_feat (the track group into copy 0 at 34), whole, and in
gv_model_bank_tables (the track parameters of each bank). Of gv_model_bank only
the instances of the bank tables and the assertions were read, and of gv_top
only the vertex instance and its bank assertion. gv_link_events,
gv_model_bank_window, gv_swap and the other units were not read.

Each case below was worked by hand from the specification and then run on
gv_vertex alone with a short testbench written for the review, which is not
kept in the repository. Its 19 cases passed. The unit test ``vertex`` passed
on seeds 1, 2 and 3, with 7,220 events each checked against its reference and
the model. Verilator -Wall and slang lint of gv_vertex and the Verible format
check of every file named above passed. No vertex proof exists, so none was
run. No fault was found.

.. list-table::
   :header-rows: 1
   :widths: 4 24 6 36 30

   * - No.
     - Finding
     - Severity
     - Case worked
     - Outcome and test
   * - V1
     - Tie rules of the windows and of the offset hold.
     - none
     - The four examples of section 7.8. Bins 9 and 10 at 100 each tie
       windows 9 and 10 at 200, and window 9 wins with offset 0 (z_PV -1440).
       Bins 9, 10 and 11 at 100, 50 and 100 give window 10 at 250 with
       offset -1 (z_PV -1440).
     - As specified. Unit test ``vertex`` (tie, offset-tie and equal-peak
       events).
   * - V2
     - Vertex in the end bins.
     - none
     - One track of pT 10 at z0 -2048, -1984, 1983 and 2047 gives z_PV
       -2016, -1952, 1952 and 2016, each with \|z0 - z_PV\| of 32 or 31.
       Window 0 never takes offset -1 and window 63 never +1.
     - As specified. Unit test ``vertex`` (bins 0, 1, 32, 62 and 63) and
       the offset assertions of gv_vertex_peak.
   * - V3
     - Weights at the clip, sum widths and saturation.
     - none
     - 28 tracks of pT 65535 with WEIGHT_CLIP 1023 give a peak of 28,644 in
       the 15-bit bin sum, and both pT sums saturate at 65535 from 21 bits.
       pT 199, 200 and 201 at WEIGHT_CLIP 200 weigh 199, 200 and 200. A
       carry-save row can drop a carry only when its total does not fit, so
       every sum is exact.
     - As specified. Unit test ``vertex`` (clip events).
   * - V4
     - Association limits and eta regions, with signed z0 and z_PV.
     - none
     - With z_PV 32 and a window of 40, z0 72 is associated and -9 is not.
       With bounds 500, 1000 and 1600 and windows 40, 60, 90 and 150, tracks
       at \|eta\| 499, 500, 999, 1000, 1599, 1600 and 2048 at their window
       and one code outside give 15 of 19 associated. The limits z0 minus
       and plus the window (-6143 to 6142) are sign-extended to 14 bits and
       compared signed.
     - As specified. Unit test ``vertex`` (association-edge and region
       events).
   * - V5
     - Selection rules, and defaults when no track is usable.
     - none
     - With MIN_STUBS 3 and MAX_CHI2 4, one track each is not present, of
       type 5, of 2 stubs and of chi2 class 5, and one sits on track lane 9,
       which is not good. Every entry of the group is invalid with key 0 and
       the summary is zero. A track of 3 stubs and chi2 class 4 is usable.
     - As specified. Unit test ``vertex`` (rejected and no-usable events).
   * - V6
     - The event's bank selects the parameters at 26, and later changes do
       not reach the event.
     - none
     - Bank 1 with WEIGHT_CLIP 10 and window 0 gives peak 20 and one
       associated track, where bank 0 would give 300 and two. Parameters
       changed after the sampling edge leave the event unchanged. Host
       writes never reach the bank of an event in flight (section 13.2).
     - As specified. Unit test ``vertex`` (alternating banks, parameters
       changing every clock), assertion of the bank in gv_top.
   * - V7
     - Reset in mid-traffic.
     - none
     - An event 4 clocks past the aligned read is cut by a 2-clock reset,
       and an event is offered at the first edge with reset high. The cut
       event never reaches the outputs, and the new one comes out with its
       own values.
     - As specified. Unit test ``vertex`` (reset at every depth).
   * - V8
     - Registered outputs and the hold into gv_feat.
     - none
     - Every output of the parts and of gv_vertex, and ``o_track_params``,
       is a flop. The aligned track words are a one-hot select of frame
       store flops under a registered select, as the design notes state.
       gv_feat samples the group and summary at 34, and the next vertex
       load is at 41 at the earliest.
     - As planned. Assertions of the hold in gv_vertex_assoc and gv_feat.
   * - V9
     - The design notes place steps in other parts than the RTL does.
     - low
     - The notes give gv_vertex_hist the usable bits, bins and weights at 26
       and the window sums and offsets at 29, and the eta region at 32, and
       name three parts. The RTL does 26 and the eta region in
       gv_vertex_select, 29 in gv_vertex_peak, and lays out four parts.
       gv_vertex_select and gv_vertex_csa are not listed.
     - Closed. The design notes now list the parts and their edges as the
       RTL has them.
   * - V10
     - The leading-track stage at 28 has not been timed.
     - low
     - gv_vertex_assoc chains three merges, each a 17-bit compare and a
       select, then a 28-way select of eta, phi and z0, in one clock. No
       timing figure of the vertex parts is recorded.
     - Closed. The stage meets setup at WC with +268.7 ps before placement
       in the 8-lane build (``make synth-lanes-8``).

The style points below are not faults and remain open.

* The widths of eta and phi in ``gv_vertex_pkg``, of the eta magnitude in
  gv_vertex_select and of the valid pipelines of the assertions in
  gv_vertex_peak and gv_vertex_hist are numbers, not named widths.
* The peak key saturation in gv_vertex_assoc can never act, because the peak
  is at most 28,644, and the window sums carry two bits that are always zero.
* gv_vertex_select sinks all of ``i_evt.info`` as unused, although its valid
  and bank bits are read.
* ``cand`` and ``lead_cand_t`` abbreviate a name, and ``usable_pt`` and
  ``usable_pt_r`` look like one register's input and output but are not.
* ``make_feat`` is written out in both gv_feat and gv_vertex_assoc.

8. Review of the 12-lane input
==============================

The plan for the 12-lane input (OBJ_LANES = 12) was reviewed before any design
work on it, in the same way, by a reviewer who had the requirements, the whole
plan and the interface specification of release 1.2. The latency edges of a
dense frame, the frame slots, two lanes' frames exchanged under the CRC, the
slot, compare, spy and record counts and the counter addresses were worked
through and found sound. The plan and the interface specification were changed
as listed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - ``make pnr`` of ``gv_sort`` in the 12-lane input. The all-pairs
       compares grow from 296 to 1,012, the rank select from 128 to 240
       object inputs of 57 bits, and the flops to about 12,000. At an
       optimistic 40 cells per compare that is about 66,000 cells in one
       unit, past the flow's capacity, where the ``gv_sort`` of release 1.2
       synthesizes to 27,323 cells.
     - medium
     - ``gv_sort`` of this build is laid out as several units cut at its own
       stage registers (the jet compare stage, the jet rank and select, and
       the other three types), each well under the flow's capacity. No stage
       is added (design notes, section 3.2).
     - ``make synth-input12``, the 12-lane input at 8
       tree lanes, for the cells of each unit, and ``make pnr
       PNR_BUILD=input12`` of each unit of the split ``gv_sort``. Not run yet.
       The synthesis step of each unit alone gives 70,790 cells in five units,
       none above 20,700 (design notes, section 7.6).
   * - L2
     - The closure named only ``gv_lane_rx``, ``gv_unpack``, ``gv_sort`` and
       ``gv_csr``. The spy input stage grows from 5,504 to 8,064 bits with 52
       macro columns instead of 36 and a paged read, and the record carries
       the flags of 16 lanes, yet ``gv_spy`` and ``gv_readout`` would not have
       been placed and routed. The unit test of ``gv_link_align`` was not
       planned in the new configuration.
     - medium
     - ``make pnr`` of every layout unit whose RTL or parameters differ in
       this build, ``gv_csr`` with ``gv_spy`` (or its split units) and
       ``gv_readout`` among them, and the unit tests of ``gv_link_align``,
       ``gv_lane_rx``, ``gv_unpack`` and ``gv_sort`` in both configurations
       (design notes, section 7). A synthesis of this build at 32 tree lanes
       was also asked for. Closure does not need it, because OBJ_LANES
       changes only logic before the feature copies, which the 8-lane
       synthesis of the build times whole, and the parts that grow with the
       tree lanes are those of the default build, which ``make
       synth-lanes-32`` times. ``make synth-input12 SYN_INPUT12_LANES=32``
       makes it all the same, since the 12-lane input ships at 32 tree lanes.
     - ``make pnr PNR_BUILD=input12`` of each changed unit of the 12-lane
       input, not run yet (design notes, section 7.6). ``gv_readout`` turned
       out the same in both builds, because the record carries the flags of
       16 lanes in every build. The register block is laid out as
       ``gv_csr_input12`` and the paged spy as ``gv_spy_input12``, as in the
       8-lane build, because with its spy it takes 87,587 cells.
       The unit tests ``link_align`` and ``sort`` (``gv_lane_rx`` inside the
       first, ``gv_unpack`` inside the second) in the default configuration
       and as ``link_align_input12`` and ``sort_input12``
       (``-GOBJ_LANES=12``), which passed in the last ``make ci`` run.
   * - L3
     - Every object lane of the 12-lane input sends standard frames. Read as
       dense, the frame of a jet lane has tag 0x0000 and CRC field 0x0000,
       and its dense CRC can match, so a few of 120,000 frames pass. The
       polynomial has the factor x + 1, so the parity of the check is fixed
       by the parity of the lane number. A standard frame passes with a
       probability of 2^-15 on lanes 0, 3, 5, 6, 12 and 15, and never on the
       other object lanes. Such a frame takes rule 2 (tag flag and
       STRAY), or rule 3b while an event with tag 0x0000 is open, and is
       then held with its trailer read as object word 7. A test that expects
       a CRC flag on every object lane fails on some seeds.
     - low
     - The test takes the expected flags from the model: no object lane is
       good unless its dense CRC happens to match, and the track lanes are
       good. Two directed standard frames whose dense CRC has been made to
       match, one with a tag that no open event carries and one with the tag
       of an open event, show how the attribution rules treat a frame of the
       wrong format that passes the CRC (interface section 5.2). The
       directed frames are sent on lanes of even parity.
     - ``std_frames_input12`` with standard frames on every object lane, and
       ``matched_crc_input12`` with the two directed frames, which passed in
       the last ``make ci`` run.
