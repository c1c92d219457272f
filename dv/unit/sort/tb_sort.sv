// =============================================================================
// tb_sort.sv : unpack and sort unit testbench
// =============================================================================

module tb_sort
  import gv_pkg::*;
#(
  parameter int unsigned OBJ_LANES = 8
);

  localparam int MAX_CYCLES = 200_000;
  localparam int HIST = 8;
  localparam int UNPACK_LAT = 1;
  localparam int SORT_LAT = 3;
  localparam int GROUPS = 4;
  localparam int PORT_LANES = 16;

  // Slot map of the build: 7 words on 8 object lanes, or 8 on 12
  localparam bit DENSE = (OBJ_LANES == 12);
  localparam int WORDS = DENSE ? 8 : 7;
  localparam int SLOTS = DENSE ? 96 : 56;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  aligned_evt_t  evt_in;
  evt_info_t     unpack_info;
  unpacked_evt_t unpack_obj;
  evt_info_t     sort_info;
  sorted_evt_t   sort_out;

  evt_info_t     direct_info_in;
  unpacked_evt_t direct_obj_in;
  evt_info_t     direct_info;
  sorted_evt_t   direct_out;

  gv_unpack #(
    .OBJ_LANES(OBJ_LANES)
  ) u_unpack (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_evt  (evt_in),
    .o_info (unpack_info),
    .o_obj  (unpack_obj)
  );

  gv_sort #(
    .OBJ_LANES(OBJ_LANES)
  ) u_sort (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_info  (unpack_info),
    .i_obj   (unpack_obj),
    .o_info  (sort_info),
    .o_sorted(sort_out)
  );

  // Driven directly, so invalid objects can carry nonzero fields
  gv_sort #(
    .OBJ_LANES(OBJ_LANES)
  ) u_sort_direct (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_info  (direct_info_in),
    .i_obj   (direct_obj_in),
    .o_info  (direct_info),
    .o_sorted(direct_out)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Jets, e/gamma, muons, taus
  function automatic int unsigned group_size(input int unsigned g);
    if (DENSE) begin
      case (g)
        0:       return 32;
        1:       return 24;
        default: return 16;
      endcase
    end
    return (g < 2) ? 16 : 8;
  endfunction

  function automatic int unsigned group_lead(input int unsigned g);
    return (g == 0) ? 4 : 2;
  endfunction

  // First slot of each type, sums last
  function automatic int unsigned type_first(input int unsigned t);
    int unsigned first;
    first = 0;
    for (int unsigned g = 0; g < t - 1; g++) first += group_size(g);
    return first;
  endfunction

  // Slot type from the slot map table
  function automatic int unsigned slot_type(input int unsigned s);
    if (DENSE) begin
      if (s <= 31) return 1;
      if (s <= 55) return 2;
      if (s <= 71) return 3;
      if (s <= 87) return 4;
      return 5;
    end
    if (s <= 15) return 1;
    if (s <= 31) return 2;
    if (s <= 39) return 3;
    if (s <= 47) return 4;
    return 5;
  endfunction

  // Object lanes 8 to 11 of the 12-lane input are lanes 12 to 15
  function automatic int unsigned slot_lane(input int unsigned s);
    int unsigned lane;
    lane = s / WORDS;
    return (lane < 8) ? lane : lane + 4;
  endfunction

  function automatic obj_t decode_word(input logic [63:0] word, input int unsigned s,
                                       input logic good);
    /* verilator no_inline_task */
    obj_t obj;
    obj = '0;
    if (word[63] && (int'(word[62:60]) == slot_type(s)) && good) begin
      obj.valid = 1'b1;
      obj.pt    = word[59:44];
      obj.eta   = word[43:32];
      obj.phi   = word[31:20];
      obj.qual  = word[19:0];
    end
    return obj;
  endfunction

  function automatic unpacked_evt_t model_unpack(input aligned_evt_t evt);
    /* verilator no_inline_task */
    unpacked_evt_t result;
    obj_t          obj;
    int unsigned   t;
    result = '0;
    for (int s = 0; s < SLOTS; s++) begin
      obj = decode_word(evt.words[s], s, evt.lane_good[slot_lane(s)]);
      t   = slot_type(s);
      case (t)
        1:       result.jet[s] = obj;
        2:       result.egam[s-type_first(t)] = obj;
        3:       result.muon[s-type_first(t)] = obj;
        4:       result.tau[s-type_first(t)] = obj;
        default: result.sums[s-type_first(t)] = obj;
      endcase
    end
    return result;
  endfunction

  function automatic obj_t group_obj(input unpacked_evt_t evt, input int unsigned g,
                                     input int unsigned i);
    case (g)
      0:       return evt.jet[i];
      1:       return evt.egam[i];
      2:       return evt.muon[i];
      default: return evt.tau[i];
    endcase
  endfunction

  // Strictly better: a later slot needs strictly more to win
  function automatic bit better(input obj_t a, input obj_t b);
    if (a.valid != b.valid) return a.valid;
    return a.pt > b.pt;
  endfunction

  function automatic sorted_evt_t model_sort(input unpacked_evt_t evt);
    /* verilator no_inline_task */
    sorted_evt_t        result;
    int                 lead;
    int                 best;
    int                 count;
    bit          [31:0] taken;
    result = '0;
    lead   = 0;
    for (int g = 0; g < GROUPS; g++) begin
      taken = '0;
      count = 0;
      for (int i = 0; i < group_size(g); i++) begin
        if (group_obj(evt, g, i).valid) count++;
      end
      case (g)
        0:       result.n_jet = 6'(count);
        1:       result.n_egam = 5'(count);
        2:       result.n_muon = 5'(count);
        default: result.n_tau = 5'(count);
      endcase
      for (int r = 0; r < group_lead(g); r++) begin
        best = -1;
        for (int i = 0; i < group_size(g); i++) begin
          if (!taken[i] && (best < 0 || better(group_obj(evt, g, i), group_obj(evt, g, best))))
            best = i;
        end
        taken[best] = 1'b1;
        result.lead[lead] = group_obj(evt, g, best);
        lead++;
      end
    end
    result.sums = evt.sums;
    return result;
  endfunction

  // Selection decided by slot order: a leading object ties with another one
  function automatic bit slot_decides(input unpacked_evt_t evt);
    /* verilator no_inline_task */
    sorted_evt_t sorted;
    obj_t        lead;
    obj_t        other;
    int          first;
    int          equal_count;
    sorted = model_sort(evt);
    first  = 0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int r = 0; r < group_lead(g); r++) begin
        lead    = sorted.lead[first+r];
        equal_count = 0;
        for (int i = 0; i < group_size(g); i++) begin
          other = group_obj(evt, g, i);
          if (other.valid && lead.valid && other.pt == lead.pt) equal_count++;
        end
        if (equal_count > 1) return 1'b1;
      end
      first += group_lead(g);
    end
    return 1'b0;
  endfunction

  function automatic string obj_str(input obj_t obj);
    return $sformatf("{v=%0d pt=%0d eta=%03h phi=%03h q=%05h}", obj.valid, obj.pt, obj.eta, obj.phi,
                     obj.qual);
  endfunction

  function automatic string unpacked_str(input unpacked_evt_t evt);
    /* verilator no_inline_task */
    string text;
    text = "";
    for (int g = 0; g < GROUPS; g++) begin
      text = {text, $sformatf("\n    group %0d:", g)};
      for (int i = 0; i < group_size(g); i++) begin
        text = {
          text, $sformatf(" %0d:%0d/%0d", i, group_obj(evt, g, i).valid, group_obj(evt, g, i).pt)
        };
      end
    end
    return text;
  endfunction

  function automatic string sorted_str(input sorted_evt_t evt);
    /* verilator no_inline_task */
    string text;
    text = $sformatf("n=%0d/%0d/%0d/%0d", evt.n_jet, evt.n_egam, evt.n_muon, evt.n_tau);
    for (int o = 0; o < LEAD_OBJS; o++)
    text = {text, $sformatf("\n    lead %0d %s", o, obj_str(evt.lead[o]))};
    for (int k = 0; k < N_SUMS; k++)
    text = {text, $sformatf("\n    sum %0d %s", k, obj_str(evt.sums[k]))};
    return text;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  typedef enum int {
    MODE_RANDOM,
    MODE_ABSENT,
    MODE_ALL_VALID,
    MODE_TYPE_EMPTY,
    MODE_TIES,
    MODE_BAD_LANES,
    MODE_TRACK_WORDS,
    MODE_EQUAL_PT,
    MODE_ONE_LANE,
    MODE_COUNT
  } mode_e;

  function automatic logic [15:0] random_pt(input int unsigned spread);
    case ($urandom_range(
      3
    ))
      0:       return 16'($urandom_range(spread));
      1:       return 16'($urandom_range(65535, 65535 - spread));
      default: return 16'($urandom);
    endcase
  endfunction

  function automatic logic [63:0] random_word(input int unsigned s, input mode_e mode,
                                              input int unsigned empty_type,
                                              input logic [15:0] tie_pt);
    /* verilator no_inline_task */
    logic [63:0] word;
    logic        present;
    logic [ 2:0] otype;
    logic [15:0] pt;
    word    = {$urandom, $urandom};
    present = ($urandom_range(9) < 7);
    otype   = ($urandom_range(3) != 0) ? 3'(slot_type(s)) : 3'($urandom_range(7));
    pt      = random_pt(4);
    case (mode)
      MODE_ABSENT: present = 1'b0;
      MODE_ALL_VALID, MODE_ONE_LANE: begin
        present = 1'b1;
        otype   = 3'(slot_type(s));
      end
      MODE_EQUAL_PT: begin
        present = 1'b1;
        otype   = 3'(slot_type(s));
        pt      = tie_pt;
      end
      MODE_TYPE_EMPTY: begin
        if (slot_type(s) == empty_type) begin
          if ($urandom_range(1) == 0) present = 1'b0;
          else otype = 3'(slot_type(s) % 5 + 1);
        end
      end
      MODE_TIES: begin
        present = ($urandom_range(3) != 0);
        otype   = 3'(slot_type(s));
        pt      = tie_pt;
      end
      MODE_TRACK_WORDS: begin
        present = 1'b1;
        if ($urandom_range(1) == 0) otype = OBJ_TRACK;
      end
      default:     ;
    endcase
    word[63]    = present;
    word[62:60] = otype;
    word[59:44] = pt;
    if (DENSE) word[19:16] = '0;
    return word;
  endfunction

  // Track words that would be valid objects of any type, which no slot may take
  function automatic logic [63:0] random_track_word();
    logic [63:0] word;
    word        = {$urandom, $urandom};
    word[63]    = ($urandom_range(3) != 0);
    word[62:60] = ($urandom_range(1) == 0) ? OBJ_TRACK : 3'($urandom_range(5, 1));
    return word;
  endfunction

  function automatic aligned_evt_t random_evt(input mode_e mode, input logic valid);
    /* verilator no_inline_task */
    aligned_evt_t evt;
    logic [127:0] bits;
    int unsigned empty_type;
    logic [15:0] tie_pt;
    empty_type     = $urandom_range(4, 1);
    tie_pt         = random_pt(2);
    bits           = {$urandom, $urandom, $urandom, $urandom};
    evt.info       = bits[$bits(evt_info_t)-1:0];
    evt.info.valid = valid;
    for (int l = 0; l < PORT_LANES; l++) evt.lane_good[l] = ($urandom_range(7) != 0);
    case (mode)
      MODE_ALL_VALID, MODE_TIES, MODE_TRACK_WORDS, MODE_EQUAL_PT: evt.lane_good = '1;
      MODE_BAD_LANES: evt.lane_good = PORT_LANES'($urandom);
      MODE_ONE_LANE: begin
        evt.lane_good = '1;
        evt.lane_good[$urandom_range(PORT_LANES-1)] = 1'b0;
      end
      default: ;
    endcase

    // Words past the build's slots are never read
    for (int s = 0; s < SLOTS_MAX; s++) begin
      evt.words[s] = (s < SLOTS) ? random_word(s, mode, empty_type, tie_pt) : {$urandom, $urandom};
    end
    for (int t = 0; t < N_TRACKS; t++) evt.tracks[t] = random_track_word();
    return evt;
  endfunction

  function automatic obj_t random_obj();
    obj_t        obj;
    logic [63:0] bits;
    bits      = {$urandom, $urandom};
    obj       = bits[$bits(obj_t)-1:0];
    obj.valid = ($urandom_range(2) != 0);
    obj.pt    = random_pt(3);
    return obj;
  endfunction

  function automatic unpacked_evt_t random_unpacked();
    /* verilator no_inline_task */
    unpacked_evt_t evt;
    for (int i = 0; i < N_JETS_MAX; i++) evt.jet[i] = random_obj();
    for (int i = 0; i < N_EGAM_MAX; i++) evt.egam[i] = random_obj();
    for (int i = 0; i < N_MUON_MAX; i++) evt.muon[i] = random_obj();
    for (int i = 0; i < N_TAU_MAX; i++) evt.tau[i] = random_obj();
    for (int k = 0; k < N_SUMS; k++) evt.sums[k] = random_obj();
    return evt;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  aligned_evt_t  stim_hist       [      HIST];
  mode_e         mode_hist       [      HIST];
  unpacked_evt_t direct_hist     [      HIST];
  evt_info_t     direct_info_hist[      HIST];
  logic          rst_hist        [      HIST];
  int            driven;
  int            checked_unpack;
  int            checked_sort;
  int            checked_direct;
  int            tie_events;
  int            equal_pt_events;
  int            mode_events     [MODE_COUNT];

  function automatic int slot_of(input int n);
    return (n % HIST + HIST) % HIST;
  endfunction

  // Valid survives when reset was high at every capturing edge
  function automatic logic expect_valid(input logic valid, input int n, input int depth);
    logic result;
    result = valid;
    for (int d = 1; d <= depth; d++) result &= rst_hist[slot_of(n-d)];
    return result;
  endfunction

  // Every slot valid with one pT: each type leads with its lowest slots
  task automatic check_equal_pt(input int n, input unpacked_evt_t evt);
    int first;
    int count;
    first = 0;
    for (int g = 0; g < GROUPS; g++) begin
      case (g)
        0:       count = int'(sort_out.n_jet);
        1:       count = int'(sort_out.n_egam);
        2:       count = int'(sort_out.n_muon);
        default: count = int'(sort_out.n_tau);
      endcase
      if (count != int'(group_size(g)))
        $fatal(1, "cycle %0d equal pT: group %0d count %0d", n, g, count);
      for (int r = 0; r < group_lead(g); r++) begin
        if (!sort_out.lead[first+r].valid || sort_out.lead[first+r] !== group_obj(evt, g, r)) begin
          $display("  expected %s", obj_str(group_obj(evt, g, r)));
          $display("  seen     %s", obj_str(sort_out.lead[first+r]));
          $fatal(1, "cycle %0d equal pT: group %0d rank %0d is not slot %0d of its type", n, g, r,
                 r);
        end
      end
      first += group_lead(g);
    end
    equal_pt_events++;
  endtask

  task automatic check_outputs(input int n);
    aligned_evt_t  stim;
    unpacked_evt_t direct;
    unpacked_evt_t exp_obj;
    sorted_evt_t   exp_sorted;
    logic          exp_valid;
    evt_info_t     exp_info;

    // Unpack, one clock
    if (driven >= UNPACK_LAT) begin
      stim      = stim_hist[slot_of(n-UNPACK_LAT)];
      exp_valid = expect_valid(stim.info.valid, n, UNPACK_LAT);
      if (unpack_info.valid !== exp_valid) begin
        $display("  expected %0d, seen %0d", exp_valid, unpack_info.valid);
        $fatal(1, "cycle %0d unpack valid mismatch", n);
      end
      if (exp_valid) begin
        exp_obj        = model_unpack(stim);
        exp_info       = stim.info;
        exp_info.valid = 1'b1;
        if (unpack_obj !== exp_obj || unpack_info !== exp_info) begin
          for (int s = 0; s < SLOTS; s++) $display("  stimulus slot %0d %016h", s, stim.words[s]);
          $display("  stimulus lane_good %016b info %p", stim.lane_good, stim.info);
          $display("  expected %s", unpacked_str(exp_obj));
          $display("  seen     %s", unpacked_str(unpack_obj));
          $display("  seen info %p", unpack_info);
          $fatal(1, "cycle %0d unpack mismatch", n);
        end
        checked_unpack++;
      end
    end

    // Unpack and sort, four clocks
    if (driven >= UNPACK_LAT + SORT_LAT) begin
      stim      = stim_hist[slot_of(n-UNPACK_LAT-SORT_LAT)];
      exp_valid = expect_valid(stim.info.valid, n, UNPACK_LAT + SORT_LAT);
      if (sort_info.valid !== exp_valid)
        $fatal(1, "cycle %0d sort valid: expected %0d, seen %0d", n, exp_valid, sort_info.valid);
      if (exp_valid) begin
        exp_obj    = model_unpack(stim);
        exp_sorted = model_sort(exp_obj);
        if (sort_out !== exp_sorted || sort_info !== stim.info) begin
          $display("  stimulus %s", unpacked_str(exp_obj));
          $display("  expected %s", sorted_str(exp_sorted));
          $display("  seen     %s", sorted_str(sort_out));
          $display("  info expected %p, seen %p", stim.info, sort_info);
          $fatal(1, "cycle %0d sort mismatch", n);
        end
        if (mode_hist[slot_of(n-UNPACK_LAT-SORT_LAT)] == MODE_EQUAL_PT) check_equal_pt(n, exp_obj);
        checked_sort++;
        if (slot_decides(exp_obj)) tie_events++;
      end
    end

    // Direct sort, three clocks
    if (driven >= SORT_LAT) begin
      direct    = direct_hist[slot_of(n - SORT_LAT)];
      exp_info  = direct_info_hist[slot_of(n - SORT_LAT)];
      exp_valid = expect_valid(exp_info.valid, n, SORT_LAT);
      if (direct_info.valid !== exp_valid) begin
        $display("  expected %0d, seen %0d", exp_valid, direct_info.valid);
        $fatal(1, "cycle %0d direct sort valid mismatch", n);
      end
      if (exp_valid) begin
        exp_sorted = model_sort(direct);
        if (direct_out !== exp_sorted || direct_info !== exp_info) begin
          $display("  stimulus %s", unpacked_str(direct));
          $display("  expected %s", sorted_str(exp_sorted));
          $display("  seen     %s", sorted_str(direct_out));
          $display("  info expected %p, seen %p", exp_info, direct_info);
          $fatal(1, "cycle %0d direct sort mismatch", n);
        end
        checked_direct++;
      end
    end
  endtask

  // One clock: check what the last edge produced, then drive the next inputs
  task automatic step(input mode_e mode, input logic valid, input logic reset_n);
    int                    n;
    aligned_evt_t          evt;
    unpacked_evt_t         direct;
    evt_info_t             info;
    logic          [127:0] bits;
    @(negedge clk);
    n = driven;
    check_outputs(n);

    evt        = random_evt(mode, valid);
    direct     = random_unpacked();
    bits       = {$urandom, $urandom, $urandom, $urandom};
    info       = bits[$bits(evt_info_t)-1:0];
    info.valid = valid;
    if (mode == MODE_TIES) begin
      for (int i = 0; i < N_JETS_MAX; i++) direct.jet[i].pt = 16'd7;
      for (int i = 0; i < N_MUON_MAX; i++) direct.muon[i].pt = 16'd7;
    end

    evt_in                       = evt;
    direct_obj_in                = direct;
    direct_info_in               = info;
    rst_n                        = reset_n;

    stim_hist[slot_of(n)]        = evt;
    mode_hist[slot_of(n)]        = mode;
    direct_hist[slot_of(n)]      = direct;
    direct_info_hist[slot_of(n)] = info;
    rst_hist[slot_of(n)]         = reset_n;
    if (valid && reset_n) mode_events[mode]++;
    driven++;
  endtask

  function automatic mode_e pick_mode();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 60) return MODE_RANDOM;
    if (roll < 68) return MODE_ABSENT;
    if (roll < 76) return MODE_ALL_VALID;
    if (roll < 84) return MODE_TYPE_EMPTY;
    if (roll < 92) return MODE_TIES;
    if (roll < 94) return MODE_BAD_LANES;
    if (roll < 96) return MODE_ONE_LANE;
    if (roll < 98) return MODE_EQUAL_PT;
    return MODE_TRACK_WORDS;
  endfunction

  typedef struct {
    mode_e mode;
    logic  valid;
    logic  reset_n;
  } cycle_t;

  cycle_t plan[$];

  function automatic void plan_cycle(input mode_e mode, input logic valid, input logic reset_n);
    cycle_t item;
    item.mode    = mode;
    item.valid   = valid;
    item.reset_n = reset_n;
    plan.push_back(item);
  endfunction

  // The first events of each call run once per mode
  function automatic void plan_events(input int events, input int spacing_min,
                                      input int spacing_max);
    int gap;
    for (int e = 0; e < events; e++) begin
      plan_cycle((e < MODE_COUNT) ? mode_e'(e) : pick_mode(), 1'b1, 1'b1);
      gap = $urandom_range(spacing_max, spacing_min);
      for (int c = 1; c < gap; c++) plan_cycle(pick_mode(), 1'b0, 1'b1);
    end
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_sort: seed %0d, %0d object lanes, %0d slots", seed, OBJ_LANES, SLOTS);
    if (OBJ_LANES != 8 && OBJ_LANES != 12) $fatal(1, "OBJ_LANES must be 8 or 12");

    driven          = 0;
    checked_unpack  = 0;
    checked_sort    = 0;
    checked_direct  = 0;
    tie_events      = 0;
    equal_pt_events = 0;
    foreach (mode_events[m]) mode_events[m] = 0;
    rst_n          = 1'b0;
    evt_in         = '0;
    direct_obj_in  = '0;
    direct_info_in = '0;

    // Reset with events offered, none may come out
    for (int c = 0; c < 6; c++) plan_cycle(pick_mode(), 1'b1, 1'b0);

    // Directed cases, one per mode, then random, every 8 clocks
    plan_events(4000, 8, 8);

    // Every clock
    plan_events(6000, 1, 1);

    // Reset in mid-traffic
    for (int c = 0; c < 3; c++) plan_cycle(pick_mode(), 1'b1, 1'b1);
    for (int c = 0; c < 2; c++) plan_cycle(pick_mode(), 1'b1, 1'b0);
    plan_events(200, 1, 1);

    // Random spacing
    plan_events(3000, 1, 12);

    // Drain
    for (int c = 0; c < 8; c++) plan_cycle(MODE_RANDOM, 1'b0, 1'b1);

    foreach (plan[i]) step(plan[i].mode, plan[i].valid, plan[i].reset_n);

    $display("tb_sort: %0d unpack, %0d sort, %0d direct sort events checked", checked_unpack,
             checked_sort, checked_direct);
    for (int m = 0; m < MODE_COUNT; m++) begin
      mode_e mode;
      mode = mode_e'(m);
      $display("tb_sort: mode %s, %0d events", mode.name(), mode_events[m]);
      if (mode_events[m] == 0) $fatal(1, "mode %s never ran", mode.name());
    end
    $display("tb_sort: %0d events with valid leading objects tied in pT", tie_events);
    $display("tb_sort: %0d events with every slot valid at one pT", equal_pt_events);
    if (equal_pt_events == 0) $fatal(1, "no event with every slot valid at one pT");
    if (checked_sort < 10000) $fatal(1, "too few events checked: %0d", checked_sort);
    if (tie_events < 100) $fatal(1, "too few tied events: %0d", tie_events);
    $display("TEST PASSED");
    $finish;
  end

endmodule
