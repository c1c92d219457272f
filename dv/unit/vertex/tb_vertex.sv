// =============================================================================
// tb_vertex.sv : vertex unit testbench against reference and model
// =============================================================================

module tb_vertex;
  import gv_pkg::*;
  import tb_vertex_ref_pkg::*;

  localparam int MAX_CYCLES = 400_000;
  localparam int LATENCY = VERTEX_AT - READ_AT;
  localparam int HIST = 64;
  localparam int NO_BIN = -1;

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
  // Device under test
  // ===========================================================================

  aligned_evt_t        evt_in;
  track_params_t [1:0] params_in;
  track_feat_t         feat_out;
  vertex_sum_t         vertex_out;

  gv_vertex u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_evt         (evt_in),
    .i_track_params(params_in),
    .o_track_feat  (feat_out),
    .o_vertex      (vertex_out)
  );

  // ===========================================================================
  // Transaction-level model
  // ===========================================================================

  import "DPI-C" function void gv_vertex_eval_dpi(
    input bit [N_TRACKS*LANE_W-1:0] tracks,
    input bit [TRACK_LANES-1:0] lane_good,
    input bit [$bits(track_params_t)-1:0] params,
    output bit [$bits(track_feat_t)-1:0] feat,
    output bit [$bits(vertex_sum_t)-1:0] vertex
  );

  typedef struct packed {
    track_feat_t feat;
    vertex_sum_t vertex;
  } model_out_t;

  function automatic model_out_t model_eval(input aligned_evt_t evt, input track_params_t params);
    bit         [$bits(track_feat_t)-1:0] feat;
    bit         [$bits(vertex_sum_t)-1:0] vertex;
    model_out_t                           out;
    gv_vertex_eval_dpi(evt.tracks, evt.lane_good[TRACK_LANE0+:TRACK_LANES], params, feat, vertex);
    out.feat   = feat;
    out.vertex = vertex;
    return out;
  endfunction

  // ===========================================================================
  // Track words and parameters
  // ===========================================================================

  typedef enum int {
    KIND_RANDOM,
    KIND_PHYSICS,
    KIND_TIES,
    KIND_ONE_TRACK,
    KIND_ONE_BIN,
    KIND_HEAVY_LIGHT,
    KIND_EQUAL_PEAKS,
    KIND_NONE_USABLE,
    KIND_CLIP,
    KIND_ASSOC_EDGE,
    KIND_REJECT,
    KIND_REGIONS,
    KIND_OFFSET_TIES,
    KIND_COUNT
  } kind_e;

  typedef enum int {
    FAIL_PRESENT,
    FAIL_TYPE,
    FAIL_LANE,
    FAIL_STUBS,
    FAIL_CHI2,
    FAIL_COUNT
  } fail_e;

  typedef struct {
    logic                valid;
    logic                reset_n;
    aligned_evt_t        evt;
    track_params_t [1:0] params;
    kind_e               kind;
    int                  expected_bin;
    int                  expected_usable;
    int                  expected_assoc;
  } cycle_t;

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic logic [63:0] track_word(input bit present, input int otype, input int pt,
                                             input int eta, input int phi, input int z0,
                                             input int stubs, input int chi2);
    logic [63:0] word;
    word        = {$urandom, $urandom};
    word[63]    = present;
    word[62:60] = 3'(otype);
    word[59:44] = 16'(pt);
    word[43:32] = 12'(eta);
    word[31:20] = 12'(phi);
    word[17:15] = 3'(chi2);
    word[14:12] = 3'(stubs);
    word[11:0]  = 12'(z0);
    return word;
  endfunction

  // A usable track under the parameters, with random charge and reserved bit
  function automatic logic [63:0] good_track(input track_params_t p, input int pt, input int z0,
                                             input int eta);
    return track_word(
      1'b1,
      OBJ_TRACK,
      pt,
      eta,
      rand_range(
        0, 4095
      ),
      z0,
      rand_range(
        int'(p.min_stubs), 7
      ),
      rand_range(
        0, int'(p.max_chi2))
    );
  endfunction

  function automatic int random_eta();
    case ($urandom_range(
      5
    ))
      0:       return -2048;
      1:       return rand_range(-2048, -1900);
      2:       return rand_range(1900, 2047);
      default: return rand_range(-2048, 2047);
    endcase
  endfunction

  function automatic int random_pt();
    case ($urandom_range(
      5
    ))
      0:       return rand_range(0, 4);
      1:       return rand_range(1000, 1100);
      2:       return rand_range(65000, 65535);
      3:       return rand_range(0, 65535);
      default: return rand_range(0, 600);
    endcase
  endfunction

  function automatic int random_z0();
    case ($urandom_range(
      5
    ))
      0:       return rand_range(-2048, -1980);
      1:       return rand_range(1980, 2047);
      default: return rand_range(-2048, 2047);
    endcase
  endfunction

  function automatic int bin_low(input int bin);
    return -2048 + 64 * bin;
  endfunction

  function automatic int in_bin(input int bin);
    return bin_low(bin) + rand_range(0, 63);
  endfunction

  function automatic track_params_t random_params();
    track_params_t p;
    p.min_stubs = ($urandom_range(3) == 0) ? 3'($urandom) : 3'($urandom_range(3));
    p.max_chi2  = ($urandom_range(3) == 0) ? 3'($urandom) : 3'($urandom_range(7, 4));
    case ($urandom_range(
      5
    ))
      0:       p.weight_clip = 10'd0;
      1:       p.weight_clip = 10'd1023;
      2:       p.weight_clip = 10'($urandom_range(8, 1));
      default: p.weight_clip = 10'($urandom);
    endcase
    if ($urandom_range(2) == 0) begin
      for (int r = 0; r < 3; r++) p.eta_bound[r] = 12'($urandom);
    end else begin
      p.eta_bound[0] = 12'($urandom_range(900, 100));
      p.eta_bound[1] = p.eta_bound[0] + 12'($urandom_range(600));
      p.eta_bound[2] = p.eta_bound[1] + 12'($urandom_range(900));
    end
    for (int r = 0; r < 4; r++) begin
      case ($urandom_range(
        4
      ))
        0:       p.assoc_window[r] = 12'($urandom);
        1:       p.assoc_window[r] = 12'($urandom_range(3));
        default: p.assoc_window[r] = 12'($urandom_range(400, 10));
      endcase
    end
    return p;
  endfunction

  // Every track usable when present, weights unclipped up to 1023
  function automatic track_params_t open_params();
    track_params_t p;
    p.min_stubs       = 3'd0;
    p.max_chi2        = 3'd7;
    p.weight_clip     = 10'd1023;
    p.eta_bound[0]    = 12'd500;
    p.eta_bound[1]    = 12'd1000;
    p.eta_bound[2]    = 12'd1600;
    p.assoc_window[0] = 12'd40;
    p.assoc_window[1] = 12'd60;
    p.assoc_window[2] = 12'd90;
    p.assoc_window[3] = 12'd150;
    return p;
  endfunction

  // A track that fails one selection rule, and passes every other
  function automatic logic [63:0] failing_track(input track_params_t p, input fail_e fail,
                                                input int pt, input int z0);
    logic [63:0] word;
    int          otype;
    word = good_track(p, pt, z0, random_eta());
    case (fail)
      FAIL_PRESENT: word[63] = 1'b0;
      FAIL_TYPE: begin
        otype = rand_range(0, 6);
        if (otype == OBJ_TRACK) otype = 7;
        word[62:60] = 3'(otype);
      end
      FAIL_STUBS: word[14:12] = 3'(rand_range(0, int'(p.min_stubs) - 1));
      FAIL_CHI2:  word[17:15] = 3'(rand_range(int'(p.max_chi2) + 1, 7));
      default:    ;
    endcase
    return word;
  endfunction

  // Rules that the parameters allow to fail
  function automatic fail_e random_fail(input track_params_t p);
    fail_e fail;
    do
    fail = fail_e'($urandom_range(FAIL_COUNT - 1));
    while ((fail == FAIL_STUBS && p.min_stubs == 0) || (fail == FAIL_CHI2 && p.max_chi2 == 7) ||
           fail == FAIL_LANE);
    return fail;
  endfunction

  // ===========================================================================
  // Events
  // ===========================================================================

  function automatic cycle_t blank_cycle();
    cycle_t         c;
    logic   [127:0] bits;
    bits             = {$urandom, $urandom, $urandom, $urandom};
    c.valid          = 1'b0;
    c.reset_n        = 1'b1;
    c.evt.info       = bits[$bits(evt_info_t)-1:0];
    c.evt.info.valid = 1'b0;
    c.evt.lane_good  = LANES_MAX'($urandom);
    for (int s = 0; s < SLOTS_MAX; s++) c.evt.words[s] = {$urandom, $urandom};
    for (int t = 0; t < N_TRACKS; t++) c.evt.tracks[t] = {$urandom, $urandom};
    c.params[0]       = random_params();
    c.params[1]       = random_params();
    c.kind            = KIND_RANDOM;
    c.expected_bin    = NO_BIN;
    c.expected_usable = -1;
    c.expected_assoc  = -1;
    return c;
  endfunction

  function automatic cycle_t make_event(input kind_e kind, input int variant);
    cycle_t        c;
    track_params_t p;
    int            bank;
    int            bin;
    int            other;
    int            z_pv;
    int            window;
    int            count;
    int            pt;
    int            t;
    fail_e         fail;

    c = blank_cycle();
    c.valid = 1'b1;
    c.kind = kind;
    c.evt.info.valid = 1'b1;
    bank = int'(c.evt.info.bank);
    c.evt.lane_good[TRACK_LANE0+:TRACK_LANES] = '1;
    p                = (kind == KIND_RANDOM || kind == KIND_PHYSICS || kind == KIND_TIES) ?
        random_params() : open_params();

    // Tracks absent unless set below
    for (t = 0; t < N_TRACKS; t++) c.evt.tracks[t][63] = 1'b0;

    case (kind)
      KIND_RANDOM: begin
        c.evt.lane_good = LANES_MAX'($urandom);
        if ($urandom_range(1) == 0) c.evt.lane_good[TRACK_LANE0+:TRACK_LANES] = '1;
        bin = rand_range(0, 63);
        for (t = 0; t < N_TRACKS; t++) begin
          c.evt.tracks[t] = track_word(
            $urandom_range(
              4
            ) != 0,
            ($urandom_range(
              5
            ) != 0) ? OBJ_TRACK : rand_range(
              0, 7
            ),
            random_pt(),
            random_eta(),
            rand_range(
              0, 4095
            ),
            ($urandom_range(
              1
            ) == 0) ? in_bin(
              bin
            ) : random_z0(),
            rand_range(
              0, 7
            ),
            rand_range(
              0, 7)
          );
        end
      end

      // A hard-scatter vertex among uniformly spread pileup
      KIND_PHYSICS: begin
        z_pv  = rand_range(-2000, 2000);
        count = rand_range(3, 12);
        for (t = 0; t < N_TRACKS; t++) begin
          if (t < count) begin
            c.evt.tracks[t] =
              good_track(p, rand_range(20, 3000), z_pv + rand_range(-20, 20), random_eta());
          end else if ($urandom_range(3) != 0) begin
            c.evt.tracks[t] =
              good_track(p, rand_range(0, 80), rand_range(-2048, 2047), random_eta());
          end
        end
      end

      // Equal pT among tracks and equal bin sums
      KIND_TIES: begin
        pt  = rand_range(1, 1023);
        bin = rand_range(0, 63);
        for (t = 0; t < N_TRACKS; t++) begin
          if ($urandom_range(3) != 0) begin
            c.evt.tracks[t] = good_track(
              p,
              ($urandom_range(
                1
              ) == 0) ? pt : random_pt(),
              in_bin(
                ($urandom_range(1) == 0) ? bin : rand_range(0, 63)
              ),
              random_eta()
            );
            if ($urandom_range(4) == 0)
              c.evt.tracks[t] = failing_track(p, random_fail(p), pt, in_bin(bin));
          end
        end
      end

      // One usable track, the rest failing a rule
      KIND_ONE_TRACK: begin
        p.min_stubs     = 3'(rand_range(1, 4));
        p.max_chi2      = 3'(rand_range(2, 6));
        t               = rand_range(0, N_TRACKS - 1);
        other           = random_z0();
        c.evt.tracks[t] = good_track(p, rand_range(1, 65535), other, random_eta());
        for (int u = 0; u < N_TRACKS; u++) begin
          if (u != t && $urandom_range(1) == 0)
            c.evt.tracks[u] = failing_track(p, random_fail(p), random_pt(), random_z0());
        end
        c.expected_bin    = (other + 2048) / 64;
        c.expected_usable = 1;
      end

      // Every track in one bin
      KIND_ONE_BIN: begin
        case (variant % 5)
          0:       bin = 0;
          1:       bin = 1;
          2:       bin = 32;
          3:       bin = 62;
          default: bin = 63;
        endcase
        for (t = 0; t < N_TRACKS; t++)
        c.evt.tracks[t] = good_track(p, rand_range(1, 65535), in_bin(bin), random_eta());
        c.expected_bin    = bin;
        c.expected_usable = N_TRACKS;
      end

      // Ten tracks of weight 100 in one bin, one of weight 5 two bins away
      KIND_HEAVY_LIGHT: begin
        bin   = (variant % 2 == 0) ? rand_range(2, 63) : rand_range(0, 61);
        other = (variant % 2 == 0) ? bin - 2 : bin + 2;
        for (int k = 0; k < 11; k++) begin
          t = (k * 5 + variant) % N_TRACKS;
          c.evt.tracks[t] =
            good_track(p, (k < 10) ? 100 : 5, in_bin((k < 10) ? bin : other), random_eta());
        end
        c.expected_bin    = bin;
        c.expected_usable = 11;
      end

      // Two separate clusters with the same weight, the lower one wins
      KIND_EQUAL_PEAKS: begin
        bin   = rand_range(0, 59);
        other = rand_range(bin + 3, 63);
        count = rand_range(1, 14);
        pt    = rand_range(1, 1023);
        for (int k = 0; k < count; k++) begin
          c.evt.tracks[2*k]   = good_track(p, pt, in_bin(bin), random_eta());
          c.evt.tracks[2*k+1] = good_track(p, pt, in_bin(other), random_eta());
        end
        c.expected_bin    = bin;
        c.expected_usable = 2 * count;
      end

      // No usable track, each entry failing a rule or absent
      KIND_NONE_USABLE: begin
        p = random_params();
        if (variant % 4 == 0) p.weight_clip = 10'd0;
        c.evt.lane_good[TRACK_LANE0+:TRACK_LANES] = 4'($urandom);
        for (t = 0; t < N_TRACKS; t++) begin
          if (variant % 4 == 0) begin
            c.evt.tracks[t] = good_track(p, random_pt(), random_z0(), random_eta());
          end else if (!c.evt.lane_good[TRACK_LANE0+t/OBJ_WORDS]) begin
            c.evt.tracks[t] = good_track(p, random_pt(), random_z0(), random_eta());
          end else begin
            c.evt.tracks[t] = failing_track(p, random_fail(p), random_pt(), random_z0());
          end
        end
        if (variant % 4 == 0) begin
          c.evt.lane_good[TRACK_LANE0+:TRACK_LANES] = '1;
          c.expected_usable = N_TRACKS;
        end else begin
          c.expected_usable = 0;
        end
      end

      // pT around and far above the weight clip
      KIND_CLIP: begin
        case (variant % 4)
          0:       p.weight_clip = 10'd1023;
          1:       p.weight_clip = 10'd1;
          default: p.weight_clip = 10'(rand_range(2, 1022));
        endcase
        bin = rand_range(0, 63);
        for (t = 0; t < N_TRACKS; t++) begin
          case ($urandom_range(
            4
          ))
            0:       pt = int'(p.weight_clip) - 1;
            1:       pt = int'(p.weight_clip);
            2:       pt = int'(p.weight_clip) + 1;
            3:       pt = 65535;
            default: pt = rand_range(int'(p.weight_clip), 65535);
          endcase
          if (pt < 0) pt = 0;
          c.evt.tracks[t] = good_track(p, pt, in_bin(bin), random_eta());
        end
        c.expected_usable = N_TRACKS;
        if (p.weight_clip != 0) c.expected_bin = bin;
      end

      // Tracks exactly at the association window and one code outside
      KIND_ASSOC_EDGE: begin
        window = rand_range(32, 900);
        for (int r = 0; r < 4; r++) p.assoc_window[r] = 12'(window);
        bin  = rand_range(16, 47);
        z_pv = bin_low(bin) + 32;
        for (t = 0; t < 10; t++) c.evt.tracks[t] = good_track(p, 2000, in_bin(bin), random_eta());
        count = 10;
        for (t = 10; t < N_TRACKS; t++) begin
          other = z_pv + ((t % 2 == 0) ? 1 : -1) * (window + ((t % 4 < 2) ? 0 : 1));
          if (other < -2048 || other > 2047) continue;
          c.evt.tracks[t] = good_track(p, 1, other, random_eta());
          if (t % 4 < 2) count++;
        end
        c.expected_bin   = bin;
        c.expected_assoc = count;
      end

      // Heavy tracks failing one rule each beside a light usable track
      KIND_REJECT: begin
        p.min_stubs = 3'(rand_range(1, 6));
        p.max_chi2  = 3'(rand_range(1, 6));
        fail        = fail_e'(variant % FAIL_COUNT);
        bin         = rand_range(0, 63);
        do other = rand_range(0, 63); while (other >= bin - 3 && other <= bin + 3);
        count = 0;
        for (t = 0; t < N_TRACKS; t++) begin
          if (t / OBJ_WORDS == 1 && fail == FAIL_LANE) begin
            c.evt.tracks[t] = good_track(p, 60000, in_bin(other), random_eta());
          end else if (t % 3 == 0) begin
            // Stub count and chi2 class at the parameter edges still pass
            c.evt.tracks[t] = good_track(p, 20, in_bin(bin), random_eta());
            c.evt.tracks[t][14:12] = p.min_stubs;
            c.evt.tracks[t][17:15] = p.max_chi2;
            count++;
          end else if (fail != FAIL_LANE) begin
            c.evt.tracks[t] = failing_track(p, fail, 60000, in_bin(other));
          end
        end
        if (fail == FAIL_LANE) c.evt.lane_good[TRACK_LANE0+1] = 1'b0;
        c.expected_bin    = bin;
        c.expected_usable = count;
      end

      // One track at each eta region's window, and one just outside
      KIND_REGIONS: begin
        int eta_abs;
        int region;
        int at_window;
        p.eta_bound[0] = 12'(rand_range(100, 600));
        p.eta_bound[1] = 12'(rand_range(int'(p.eta_bound[0]) + 1, 1200));
        p.eta_bound[2] = 12'(rand_range(int'(p.eta_bound[1]) + 1, 2000));
        for (int r = 0; r < 4; r++) p.assoc_window[r] = 12'(rand_range(40, 400) + 100 * r);
        bin  = rand_range(24, 39);
        z_pv = bin_low(bin) + 32;
        for (t = 0; t < 8; t++) c.evt.tracks[t] = good_track(p, 2000, in_bin(bin), 0);
        count = 8;
        for (t = 8; t < N_TRACKS; t++) begin
          region = t % 4;
          case ((t / 4) % 3)
            0: eta_abs = (region == 0) ? 0 : int'(p.eta_bound[region-1]);
            1: eta_abs = (region == 3) ? 2048 : int'(p.eta_bound[region]) - 1;
            default:
            eta_abs = rand_range(
              (region == 0) ? 0 : int'(p.eta_bound[region-1]),
              (region == 3) ? 2048 : int'(p.eta_bound[region]) - 1
            );
          endcase
          at_window = (t / 2) % 2;
          other  = z_pv + ((t % 2 == 0) ? 1 : -1) *
              (int'(p.assoc_window[region]) + (at_window ? 0 : 1));
          if (other < -2048 || other > 2047) continue;
          c.evt.tracks[t] = good_track(
            p, 1, other, ($urandom_range(1) == 0 && eta_abs < 2048) ? eta_abs : -eta_abs);
          if (at_window) count++;
        end
        c.expected_bin   = bin;
        c.expected_assoc = count;
      end

      // Equal bins inside the winning window: weights of the lower,
      // middle and upper bin in shares of one pT, and the bin that must hold
      // the vertex
      KIND_OFFSET_TIES: begin
        int shares [3];
        int target;
        pt = rand_range(1, 78);
        case (variant % 5)
          0: begin
            shares  = '{5, 5, 3};
            bin    = rand_range(1, 62);
            target = bin;
          end
          1: begin
            shares  = '{5, 3, 5};
            bin    = rand_range(1, 62);
            target = bin - 1;
          end
          2: begin
            shares  = '{3, 5, 5};
            bin    = rand_range(1, 62);
            target = bin;
          end
          3: begin
            shares  = '{0, 5, 5};
            bin    = 0;
            target = 0;
          end
          default: begin
            shares  = '{5, 5, 0};
            bin    = 63;
            target = 62;
          end
        endcase
        t = 0;
        for (int d = 0; d < 3; d++) begin
          for (int k = 0; k < shares[d]; k++) begin
            c.evt.tracks[t] = good_track(p, pt, in_bin(bin - 1 + d), random_eta());
            t++;
          end
        end
        c.expected_bin    = target;
        c.expected_usable = t;
      end

      default: ;
    endcase

    c.params[bank] = p;
    return c;
  endfunction

  // ===========================================================================
  // Expected outputs and checks
  // ===========================================================================

  cycle_t         hist             [      HIST];
  vertex_result_t result_hist      [      HIST];
  model_out_t     model_hist       [      HIST];
  int             driven;
  int             last_event;
  int             checked;
  int             held_checks;
  int             generated_checks;
  int             model_checks;
  int             kind_events      [KIND_COUNT];
  int             offset_wins      [         3];
  int             window_ties;
  int             lead_ties;
  int             no_vertex_usable;
  int             bank_events      [         2];

  function automatic int slot_of(input int n);
    return (n % HIST + HIST) % HIST;
  endfunction

  // An event reaches the output when reset was high at every capturing edge
  function automatic bit survives(input int n);
    for (int d = 0; d < LATENCY; d++) if (!hist[slot_of(n+d)].reset_n) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string feat_str(input track_feat_t feat);
    string text;
    text = "";
    for (int i = 0; i < N_TRACK_FEAT; i++)
    text = {text, $sformatf(" %0d:%0d/%0d", i, feat[i].valid, feat[i].key)};
    return text;
  endfunction

  task automatic report_event(input int n, input vertex_result_t r);
    cycle_t c;
    c = hist[slot_of(n)];
    $display("  event of cycle %0d, kind %s, bank %0d", n, c.kind.name(), c.evt.info.bank);
    $display("  params %p", c.params[c.evt.info.bank]);
    $display("  lane_good %03h", c.evt.lane_good);
    for (int t = 0; t < N_TRACKS; t++) begin
      $display("  track %2d %016h usable %0d bin %2d weight %4d region %0d assoc %0d", t,
               c.evt.tracks[t], r.usable[t], r.bin[t], r.weight[t], r.region[t], r.assoc[t]);
    end
    for (int b = 0; b < 64; b++) begin
      if (r.bin_sum[b] != 0 || r.window_sum[b] != 0)
        $display(
          "  bin %2d sum %5d window %5d offset %0d", b, r.bin_sum[b], r.window_sum[b], r.offset[b]
        );
    end
    $display("  best window %0d peak %0d z_pv %0d leads %0d %0d", r.best_window, r.peak, r.z_pv,
             r.lead[0], r.lead[1]);
  endtask

  task automatic check_outputs(input int m);
    int             n;
    vertex_result_t r;
    cycle_t         c;
    int             z_expected;

    if (last_event < 0) return;
    n = last_event;
    r = result_hist[slot_of(n)];
    c = hist[slot_of(n)];

    if (feat_out !== r.feat || vertex_out !== r.vertex) begin
      report_event(n, r);
      $display("  expected%s", feat_str(r.feat));
      $display("  seen    %s", feat_str(feat_out));
      $display("  vertex expected %p, seen %p", r.vertex, vertex_out);
      $fatal(1, "cycle %0d: output mismatch for the event of cycle %0d", m, n);
    end
    if (feat_out !== model_hist[slot_of(
        n
      )].feat || vertex_out !== model_hist[slot_of(
        n
      )].vertex) begin
      report_event(n, r);
      $display("  model   %s", feat_str(model_hist[slot_of(n)].feat));
      $display("  seen    %s", feat_str(feat_out));
      $display("  vertex model %p, seen %p", model_hist[slot_of(n)].vertex, vertex_out);
      $fatal(1, "cycle %0d: output and model differ for the event of cycle %0d", m, n);
    end

    if (m != n + LATENCY) begin
      held_checks++;
      return;
    end
    checked++;
    model_checks++;

    // The generated vertex, independent of the reference
    if (c.expected_bin != NO_BIN) begin
      z_expected = -2048 + 64 * c.expected_bin + 32;
      if (!feat_out[TF_ZPV].valid || int'(vertex_out.z_pv) != z_expected) begin
        report_event(n, r);
        $fatal(1, "cycle %0d: %s event: z_PV %0d, generated vertex bin %0d gives %0d", m,
               c.kind.name(), vertex_out.z_pv, c.expected_bin, z_expected);
      end
      generated_checks++;
    end
    if (c.expected_usable >= 0 && int'(feat_out[TF_USABLE_N].key) != c.expected_usable) begin
      report_event(n, r);
      $fatal(1, "cycle %0d: %s event: %0d usable tracks, generated %0d", m, c.kind.name(),
             feat_out[TF_USABLE_N].key, c.expected_usable);
    end
    if (c.expected_assoc >= 0 && int'(vertex_out.assoc_count) != c.expected_assoc) begin
      report_event(n, r);
      $fatal(1, "cycle %0d: %s event: %0d associated tracks, generated %0d", m, c.kind.name(),
             vertex_out.assoc_count, c.expected_assoc);
    end
    if (c.expected_usable == 0 && (feat_out != '0 || vertex_out != '0)) begin
      report_event(n, r);
      $fatal(1, "cycle %0d: event without a vertex has a valid entry or summary", m);
    end
  endtask

  // Coverage of the rules that the random events reach
  function automatic void count_cases(input vertex_result_t r, input cycle_t c);
    int equal;
    int pt_lead;
    if (r.exists) offset_wins[r.offset[r.best_window]+1]++;
    equal = 0;
    for (int w = 0; w < 64; w++) if (r.exists && r.window_sum[w] == r.peak) equal++;
    if (equal > 3) window_ties++;
    if (r.lead[1] >= 0) begin
      pt_lead = int'(c.evt.tracks[r.lead[1]][59:44]);
      for (int t = 0; t < N_TRACKS; t++) begin
        if (t != r.lead[1] && r.usable[t] && int'(c.evt.tracks[t][59:44]) == pt_lead) begin
          lead_ties++;
          break;
        end
      end
    end
    if (!r.exists && r.usable_count > 0) no_vertex_usable++;
  endfunction

  // One clock: check what the last edge produced, then drive the next inputs
  task automatic step(input cycle_t c);
    int n;
    @(negedge clk);
    n = driven;

    // The event LATENCY cycles back becomes the expected output if it survived
    if (n >= LATENCY && hist[slot_of(n-LATENCY)].valid && survives(n - LATENCY))
      last_event = n - LATENCY;
    check_outputs(n);

    evt_in           = c.evt;
    params_in        = c.params;
    rst_n            = c.reset_n;
    hist[slot_of(n)] = c;
    if (c.valid) begin
      result_hist[slot_of(n)] = evaluate(c.evt, c.params[c.evt.info.bank]);
      model_hist[slot_of(n)]  = model_eval(c.evt, c.params[c.evt.info.bank]);
      if (c.reset_n) begin
        kind_events[c.kind]++;
        bank_events[c.evt.info.bank]++;
        count_cases(result_hist[slot_of(n)], c);
      end
    end
    driven++;
  endtask

  // ===========================================================================
  // Plan
  // ===========================================================================

  cycle_t plan[$];

  function automatic kind_e random_kind();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 45) return KIND_RANDOM;
    if (roll < 65) return KIND_PHYSICS;
    if (roll < 75) return KIND_TIES;
    return kind_e'($urandom_range(KIND_COUNT - 1, KIND_ONE_TRACK));
  endfunction

  // Idle cycles keep the parameters of the last event unless they churn
  function automatic void plan_gap(input int gap, input bit churn);
    cycle_t c;
    cycle_t last;
    last = plan[$];
    for (int i = 1; i < gap; i++) begin
      c = blank_cycle();
      if (!churn) c.params = last.params;
      plan.push_back(c);
    end
  endfunction

  function automatic void plan_event(input kind_e kind, input int variant, input int bank,
                                     input int gap, input bit churn);
    cycle_t c;
    c = make_event(kind, variant);
    if (bank >= 0) begin
      c.params[bank]   = c.params[c.evt.info.bank];
      c.evt.info.bank  = 1'(bank);
      c.params[1-bank] = random_params();
    end
    plan.push_back(c);
    plan_gap(gap, churn);
  endfunction

  function automatic int random_gap();
    return ($urandom_range(3) == 0) ? rand_range(MARKER_SPACING, 14) : MARKER_SPACING;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    cycle_t      c;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_vertex: seed %0d, reference from the specification and the model", seed);

    driven           = 0;
    last_event       = -1;
    checked          = 0;
    held_checks      = 0;
    generated_checks = 0;
    model_checks     = 0;
    window_ties      = 0;
    lead_ties        = 0;
    no_vertex_usable = 0;
    foreach (kind_events[k]) kind_events[k] = 0;
    foreach (offset_wins[k]) offset_wins[k] = 0;
    foreach (bank_events[k]) bank_events[k] = 0;
    rst_n     = 1'b0;
    evt_in    = '0;
    params_in = '0;

    // Reset with events offered, none may come out
    for (int i = 0; i < 4; i++) begin
      c         = make_event(KIND_RANDOM, 0);
      c.reset_n = 1'b0;
      plan.push_back(c);
      plan_gap(2, 1'b1);
    end
    c = blank_cycle();
    plan.push_back(c);

    // Directed cases, several variants each, banks alternating
    for (int k = KIND_ONE_TRACK; k < KIND_COUNT; k++) begin
      for (int v = 0; v < 20; v++) plan_event(kind_e'(k), v, v % 2, MARKER_SPACING, 1'b0);
    end

    // Every kind at random, parameters churning between events
    for (int e = 0; e < 3000; e++) plan_event(random_kind(), e, -1, random_gap(), 1'b1);

    // Alternating banks with differing parameters
    for (int e = 0; e < 1000; e++) plan_event(random_kind(), e, e % 2, MARKER_SPACING, 1'b1);

    // Reset in mid-traffic, at every depth of an event in flight, then an
    // event in the first cycle after reset
    for (int depth = 0; depth <= LATENCY; depth++) begin
      plan_event(random_kind(), depth, -1, depth + 1, 1'b1);
      for (int i = 0; i < 2; i++) begin
        c         = blank_cycle();
        c.reset_n = 1'b0;
        if (i == 1) begin
          c         = make_event(random_kind(), depth);
          c.reset_n = 1'b0;
        end
        plan.push_back(c);
      end
      plan_event(random_kind(), depth, -1, MARKER_SPACING, 1'b1);
      plan_event(random_kind(), depth, -1, MARKER_SPACING, 1'b1);
    end

    // Random kinds again at the closest spacing
    for (int e = 0; e < 3000; e++) plan_event(random_kind(), e, -1, MARKER_SPACING, 1'b0);

    // Drain
    plan_gap(2 * LATENCY, 1'b1);

    foreach (plan[i]) step(plan[i]);

    $display("tb_vertex: %0d events checked against the reference, %0d against the model", checked,
             model_checks);
    $display("tb_vertex: %0d held-output checks, %0d generated vertex checks", held_checks,
             generated_checks);
    for (int k = 0; k < KIND_COUNT; k++) begin
      kind_e kind;
      kind = kind_e'(k);
      $display("tb_vertex: kind %s, %0d events", kind.name(), kind_events[k]);
      if (kind_events[k] == 0) $fatal(1, "kind %s never ran", kind.name());
    end
    $display("tb_vertex: winning offsets -1/0/+1: %0d %0d %0d, window ties %0d, lead ties %0d",
             offset_wins[0], offset_wins[1], offset_wins[2], window_ties, lead_ties);
    $display("tb_vertex: usable tracks without a vertex %0d, bank 0/1 events %0d %0d",
             no_vertex_usable, bank_events[0], bank_events[1]);
    if (checked < 7000) $fatal(1, "too few events checked: %0d", checked);
    if (offset_wins[0] == 0 || offset_wins[2] == 0) $fatal(1, "an outer offset never won");
    if (window_ties == 0 || lead_ties == 0) $fatal(1, "no window or lead ties");
    if (no_vertex_usable == 0) $fatal(1, "no event with usable tracks and no vertex");
    $display("TEST PASSED");
    $finish;
  end

endmodule
