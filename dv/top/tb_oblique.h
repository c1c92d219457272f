// =============================================================================
// tb_oblique.h : oblique node tests of the top-level testbench
// =============================================================================

#ifndef GV_TB_OBLIQUE_H
#define GV_TB_OBLIQUE_H

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <utility>
#include <vector>

namespace gvtb {

using TableWords = std::vector<std::pair<uint32_t, uint32_t>>;

// =============================================================================
// Node evaluation of the interface specification (section 8.1)
// =============================================================================

struct ObliqueNode {
  int     fa        = 0;
  int     fb        = 0;
  int     wa        = 0;
  int     wb        = 0;
  int32_t threshold = 0;
  bool    dflt      = false;
};

// Entry of a 144-entry vector by an 8-bit index; 144 to 255 are never valid
const gv::Feature& entry(const gv::Feature* feat, int index) {
  static const gv::Feature never;
  return index >= 0 && index < gv::kFeatures ? feat[index] : never;
}

bool goesRight(const ObliqueNode& node, const gv::Feature* feat) {
  const gv::Feature& a = entry(feat, node.fa);
  const gv::Feature& b = entry(feat, node.fb);
  if ((node.wa != 0 && !a.valid) || (node.wb != 0 && !b.valid)) return node.dflt;
  const int64_t sum = int64_t(node.wa) * a.key + int64_t(node.wb) * b.key;
  return sum >= node.threshold;
}

// =============================================================================
// Last tree of a lane
// =============================================================================

// Every node goes right and every leaf is zero, except tree 7 of one lane:
// its root is an oblique split, the nodes below it go right, and its leaf 63
// (the end of the all-right path) holds the only non-zero leaf of the model
struct LastTreeModel {
  int         lane  = 0;
  int         cls   = 0;
  int16_t     leaf  = 0;
  ObliqueNode root;
};

TableWords lastTreeWords(int lanes, const LastTreeModel& m) {
  TableWords words;
  for (int l = 0; l < lanes; ++l) {
    for (int t = 0; t < gv::kTreesPerLane; ++t) {
      const bool chosen = l == m.lane && t == gv::kTreesPerLane - 1;
      for (uint32_t h = 0; h < 63; ++h) {
        const bool root = chosen && h == 0;
        words.push_back({window::node(l, t, h, 0), root ? window::splitWord(m.root.fa, m.root.fb, m.root.wa, m.root.wb)
                                                        : window::rightSplit()});
        words.push_back({window::node(l, t, h, 1), root ? window::thresholdWord(m.root.threshold, m.root.dflt)
                                                        : window::rightThreshold()});
      }
      for (int r = 0; r < 32; ++r) {
        const uint32_t value = chosen && r == 31 ? uint32_t(uint16_t(m.leaf)) << 16 : 0u;
        words.push_back({window::leafRow(l, t, r), value});
      }
    }
    const uint32_t classes = l == m.lane ? uint32_t(m.cls) << (2 * (gv::kTreesPerLane - 1)) : 0u;
    words.push_back({window::classWord(l), classes});
  }

  // Base scores zero. Cut 0 is score 0 >= 100, cut 1 score 1 < -299, cut 2
  // score 0 < -299, each alone in the mask of the trigger of its number.
  for (uint32_t c = 0; c < uint32_t(gv::kClasses); ++c) words.push_back({window::wide(window::kBaseScore + c), 0});
  const uint32_t cut_thr[3] = {100, uint32_t(-299) & 0xFFFFFF, uint32_t(-299) & 0xFFFFFF};
  const uint32_t cut_ctl[3] = {window::cutWord(0, false, false), window::cutWord(1, false, true),
                               window::cutWord(0, false, true)};
  for (uint32_t j = 0; j < uint32_t(gv::kCuts); ++j) {
    words.push_back({window::wide(window::kCut + 2 * j), j < 3 ? cut_thr[j] : 0u});
    words.push_back({window::wide(window::kCut + 2 * j + 1), j < 3 ? cut_ctl[j] : 0u});
  }
  for (uint32_t i = 0; i < uint32_t(gv::kTriggers); ++i) {
    words.push_back({window::wide(window::kTrigger + 4 * i), i < 3 ? 1u << i : 0u});
    words.push_back({window::wide(window::kTrigger + 4 * i + 1), 0});
    words.push_back({window::wide(window::kTrigger + 4 * i + 2), 0});
    words.push_back({window::wide(window::kPrescale + i), 1});
  }
  return words;
}

// Lane 0 tree 7 scores 100 in class 0 when the leading jet's pT exceeds the
// second's by at least 100, or when either is invalid. The last lane's tree 7
// scores -300 in class 1 when 3 eta - phi of the leading jet reaches 4096,
// and 0 when the jet is invalid. Each model runs on a bank of its own.
int testEdgeLastTree(Bench& bench) {
  const Options& o = bench.options();
  const gv::BuildConfig& config = bench.model().config();
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(budget(o.events * 2, 8) + 1200000);

  LastTreeModel first;
  first.lane = 0;
  first.cls = 0;
  first.leaf = 100;
  first.root = {0, 4, 1, -1, 100, true};
  LastTreeModel last;
  last.lane = config.tree_lanes - 1;
  last.cls = 1;
  last.leaf = -300;
  last.root = {1, 2, 3, -1, 4096, false};
  const LastTreeModel* by_bank[2] = {&last, &first};

  struct Tally {
    uint64_t events = 0, right = 0, left = 0, accepts = 0;
  } tally[2];
  bench.setResultHook([&](const gv::EventResult& x) {
    const LastTreeModel& m = *by_bank[x.bank];
    const bool right = goesRight(m.root, x.feat);
    int32_t expected[gv::kClasses] = {};
    if (right) expected[config.multiclass_en ? m.cls : 0] = m.leaf;
    for (int c = 0; c < gv::kClasses; ++c) {
      if (x.scores[c] != expected[c]) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "last-tree model of lane %d: event %u (tag 0x%04x) score %d is %d in the model, the node "
                      "evaluation gives %d",
                      m.lane, x.number, x.tag, c, x.scores[c], expected[c]);
        bench.fail(text);
      }
    }
    const bool accept = expected[0] >= 100 || expected[1] < -299 || expected[0] < -299;
    if (x.accept != accept) bench.fail("last-tree model: accept differs from the cut on the tree 7 leaf");
    Tally& t = tally[x.bank];
    ++t.events;
    ++(right ? t.right : t.left);
    if (accept) ++t.accepts;
  });

  // Bank 1 holds the lane 0 model, bank 0 the last lane's
  resetFor(bench, 4);
  expectRead(bench, gv::kRegId, gv::kIdValue);
  loadWords(bench, lastTreeWords(config.tree_lanes, first));
  loadTrackParams(bench);
  bench.write(gv::kRegBankSel, 1);
  loadWords(bench, lastTreeWords(config.tree_lanes, last));
  loadTrackParams(bench);
  const ApbOp leaf = bench.read(window::leafRow(last.lane, gv::kTreesPerLane - 1, 31));
  if (leaf.err || leaf.rdata != uint32_t(uint16_t(last.leaf)) << 16)
    bench.fail("leaf row of the last tree read back wrong");
  expectRead(bench, window::leafRow(last.lane, gv::kTreesPerLane - 1, 30), 0);

  for (int bank : {1, 0}) {
    configure(bench, bank, o.latency, 0, 0x7);
    enableRun(bench, true);
    bench.traffic().start(bench.edge() + 20, o.events);
    bench.drain();
    enableRun(bench, false);
    waitIdle(bench);
  }

  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  for (int bank : {1, 0}) {
    const Tally& t = tally[bank];
    std::printf("tree 7 of lane %d: %" PRIu64 " events, root right %" PRIu64 ", left %" PRIu64 ", accepts %" PRIu64
                "\n",
                by_bank[bank]->lane, t.events, t.right, t.left, t.accepts);
    if (t.right == 0 || t.left == 0 || t.accepts == 0 || t.accepts == t.events)
      bench.fail("coverage: a last-tree model saw one direction or one accept value only");
  }
  return 0;
}

// =============================================================================
// Single-word rewrites of node pairs
// =============================================================================

// Both nodes of a pair (the root alone at level 0) and their words
struct NodePair {
  int      lane  = 0;
  int      tree  = 0;
  int      level = 0;
  int      pair  = 0;
  std::vector<uint32_t> addrs;
};

uint32_t nodeWordMask(uint32_t addr) {
  return ((addr - window::kLaneBase) / 4) % 2 == 0 ? window::kSplitMask : window::kThresholdMask;
}

uint32_t randomNodeWord(Random& random, uint32_t addr) {
  uint32_t value;
  if (nodeWordMask(addr) == window::kSplitMask) {
    auto feature = [&]() {
      if (random.chance(0.7)) return random.range(0, 55);
      return random.chance(0.5) ? random.range(128, 143) : random.range(0, 255);
    };
    auto weight = [&]() {
      const int pick = random.range(0, 9);
      if (pick == 0) return 0;
      if (pick == 1) return -128;
      if (pick == 2) return 127;
      return random.range(-128, 127);
    };
    value = window::splitWord(feature(), feature(), weight(), weight());
  } else {
    const int pick = random.range(0, 9);
    int32_t threshold = random.range(-70000, 70000);
    if (pick == 0) threshold = window::kThresholdMin;
    if (pick == 1) threshold = window::kThresholdMax;
    if (pick == 2) threshold = int32_t(random.bits() & 0x1FFFFFF) - (1 << 24);
    value = window::thresholdWord(threshold, random.chance(0.5));
  }
  // Unused bits set at random, which the block must drop
  if (random.chance(0.3)) value |= uint32_t(random.bits()) & ~nodeWordMask(addr);
  return value;
}

int testEdgeNodeWords(Bench& bench) {
  const Options& o = bench.options();
  const int lanes = bench.model().config().tree_lanes;
  bench.setTrafficConfig(physicsTraffic());
  bench.setMaxCycles(budget(o.events, 8) + 1200000);
  Random random(o.seed * 977 + 3);

  // The ensemble into bank 1, through the window while bank 0 is active
  resetFor(bench, 4);
  expectRead(bench, gv::kRegId, gv::kIdValue);
  const Ensemble ensemble = requireEnsemble(bench, o.ensemble);
  loadTables(bench, ensemble);

  // Three pairs per level, on the first lane, the last lane and one between
  std::vector<NodePair> pairs;
  for (int level = 0; level < gv::kLevels; ++level) {
    for (int k = 0; k < 3; ++k) {
      NodePair p;
      p.lane = k == 0 ? 0 : k == 1 ? lanes - 1 : random.range(1, lanes - 2);
      p.tree = random.range(0, gv::kTreesPerLane - 1);
      p.level = level;
      p.pair = level == 0 ? 0 : random.range(0, (1 << (level - 1)) - 1);
      const int nodes = level == 0 ? 1 : 2;
      for (int n = 0; n < nodes; ++n) {
        const uint32_t h = window::heap(level, level == 0 ? 0 : 2 * p.pair + n);
        p.addrs.push_back(window::node(p.lane, p.tree, h, 0));
        p.addrs.push_back(window::node(p.lane, p.tree, h, 1));
      }
      pairs.push_back(p);
    }
  }
  std::shuffle(pairs.begin(), pairs.end(), std::mt19937(uint32_t(o.seed)));

  // Reads and writes go back to back. Every read is checked by the model and
  // against the values written here.
  std::map<uint32_t, uint32_t> shadow;
  std::vector<ApbOp> log;
  uint64_t writes = 0, reads = 0;
  auto queueRead = [&](uint32_t addr) {
    ApbOp op;
    op.addr = addr;
    bench.queue(op);
  };
  auto queueWrite = [&](uint32_t addr, uint32_t data) {
    ApbOp op;
    op.write = true;
    op.addr = addr;
    op.data = data;
    bench.queue(op);
  };
  auto settle = [&]() {
    log.clear();
    bench.logApb(&log);
    bench.waitApb();
    bench.logApb(nullptr);
    for (const ApbOp& op : log) {
      if (op.err) bench.fail("node word access refused");
      if (op.write) {
        shadow[op.addr] = op.data & nodeWordMask(op.addr);
        ++writes;
        continue;
      }
      const auto known = shadow.find(op.addr);
      if (known == shadow.end()) {
        shadow[op.addr] = op.rdata;
      } else if (op.rdata != known->second) {
        char text[200];
        std::snprintf(text, sizeof text, "node word 0x%05x read 0x%08x at edge %" PRIu64 ", written as 0x%08x", op.addr,
                      op.rdata, op.edge, known->second);
        bench.fail(text);
      }
      ++reads;
    }
  };

  for (const NodePair& p : pairs) {
    for (uint32_t addr : p.addrs) queueRead(addr);
    settle();

    // Single words in random order, each followed at once by every word of the pair
    for (int step = 0; step < 6; ++step) {
      const uint32_t target = p.addrs[size_t(random.range(0, int(p.addrs.size()) - 1))];
      queueWrite(target, randomNodeWord(random, target));
      std::vector<uint32_t> order = p.addrs;
      std::shuffle(order.begin(), order.end(), std::mt19937(uint32_t(random.bits())));
      for (uint32_t addr : order) queueRead(addr);
      settle();
    }

    // Every word of the pair written back to back, then read
    std::vector<uint32_t> order = p.addrs;
    std::shuffle(order.begin(), order.end(), std::mt19937(uint32_t(random.bits())));
    for (uint32_t addr : order) queueWrite(addr, randomNodeWord(random, addr));
    for (uint32_t addr : p.addrs) queueRead(addr);
    settle();
  }

  // The whole set again after every pair was written
  for (const NodePair& p : pairs)
    for (uint32_t addr : p.addrs) queueRead(addr);
  settle();
  std::printf("node words: %zu pairs, %" PRIu64 " writes, %" PRIu64 " reads checked\n", pairs.size(),
              writes, reads);

  // Traffic on the rewritten bank
  configure(bench, 1, o.latency, ensemble.veto_mask, ensemble.accept_mask);
  enableRun(bench, true);
  bench.traffic().start(bench.edge() + 20, o.events);
  bench.drain();
  compareCounters(bench);
  printStats(bench);
  requireDecisions(bench);
  return 0;
}

// =============================================================================
// Trees evaluated from the tables
// =============================================================================

// Every event's scores are evaluated again here from the table words of its
// bank, node by node as section 8 of the interface specification gives them,
// and compared with the model. The node kinds and cases met are counted.
struct NodeCounts {
  uint64_t events = 0, axis = 0, oblique = 0, oblique_default = 0, one_used_default = 0, unused_invalid = 0,
           zero_weights = 0;
};

void countNode(const ObliqueNode& node, const gv::Feature* feat, NodeCounts* counts) {
  const bool used_a = node.wa != 0, used_b = node.wb != 0;
  const bool bad_a = used_a && !entry(feat, node.fa).valid, bad_b = used_b && !entry(feat, node.fb).valid;
  if (!used_a && !used_b) {
    ++counts->zero_weights;
  } else if (used_a && used_b) {
    ++counts->oblique;
    if (bad_a || bad_b) ++counts->oblique_default;
  } else {
    if (node.wa == 1 && node.wb == 0) ++counts->axis;
    if (bad_a || bad_b) ++counts->one_used_default;
    const int unused = used_a ? node.fb : node.fa;
    if (!(bad_a || bad_b) && !entry(feat, unused).valid) ++counts->unused_invalid;
  }
}

// Scores of one event from the table words of its bank, read by byte address
template <class Word>
void tableScores(Word word, const gv::BuildConfig& config, const gv::Feature* feat, int32_t* scores,
                 NodeCounts* counts) {
  int64_t sums[gv::kClasses] = {};
  for (int l = 0; l < config.tree_lanes; ++l) {
    const uint32_t classes = word(window::classWord(l));
    for (int t = 0; t < gv::kTreesPerLane; ++t) {
      uint32_t h = 0;
      bool right = false;
      for (int level = 0; level < gv::kLevels; ++level) {
        const uint32_t split = word(window::node(l, t, h, 0));
        const uint32_t thr = word(window::node(l, t, h, 1));
        ObliqueNode node;
        node.fa = int(split & 0xFF);
        node.fb = int((split >> 8) & 0xFF);
        node.wa = int(int8_t(uint8_t(split >> 16)));
        node.wb = int(int8_t(uint8_t(split >> 24)));
        node.threshold = int32_t((thr & 0x1FFFFFF) ^ 0x1000000) - 0x1000000;
        node.dflt = (thr >> 31) != 0;
        right = goesRight(node, feat);
        countNode(node, feat, counts);
        if (level < gv::kLevels - 1) h = 2 * h + 1 + uint32_t(right);
      }
      const int row = int(h) - 31;
      const uint32_t leaves = word(window::leafRow(l, t, row));
      const int16_t leaf = int16_t(uint16_t(right ? leaves >> 16 : leaves));
      const int cls = config.multiclass_en ? int((classes >> (2 * t)) & 3) : 0;
      sums[cls] += leaf;
    }
  }
  for (int c = 0; c < gv::kClasses; ++c) {
    scores[c] = 0;
    if (c == 0 || config.multiclass_en) {
      const uint32_t base = word(window::wide(window::kBaseScore + uint32_t(c))) & 0xFFFFFF;
      const int64_t total = int64_t(int32_t(base << 8) >> 8) + sums[c];
      scores[c] = int32_t(std::min<int64_t>(gv::kScoreMax, std::max<int64_t>(gv::kScoreMin, total)));
    }
  }
}

class TreeCheck {
 public:
  // Mode "check" compares only. "oblique" also requires oblique nodes, some
  // of them on an invalid feature, and "mixed" requires axis nodes as well,
  // some with an invalid unused feature.
  TreeCheck(Bench& bench, const std::string& mode) : bench_(bench), mode_(mode) {
    bench_.setResultHook([this](const gv::EventResult& x) { check(x); });
  }

  void finish() {
    const NodeCounts& n = counts_;
    std::printf("nodes evaluated over %" PRIu64 " events: axis %" PRIu64 ", oblique %" PRIu64
                " (default taken %" PRIu64 "), one weight zero with the used feature invalid %" PRIu64
                ", unused feature invalid and ignored %" PRIu64 ", both weights zero %" PRIu64 "\n",
                n.events, n.axis, n.oblique, n.oblique_default, n.one_used_default, n.unused_invalid, n.zero_weights);
    if (n.events == 0) bench_.fail("tree check: no event evaluated");
    if (mode_ != "check" && (n.oblique == 0 || n.oblique_default == 0))
      bench_.fail("coverage: no oblique node, or none on an invalid feature");
    if (mode_ == "mixed" && (n.axis == 0 || n.unused_invalid == 0))
      bench_.fail("coverage: no axis node, or no node with an invalid unused feature");
  }

 private:
  uint32_t word(int bank, uint32_t addr) const { return bench_.model().peekTable(bank, addr / 4); }

  void check(const gv::EventResult& x) {
    int32_t expected[gv::kClasses];
    const int bank = x.bank;
    tableScores([&](uint32_t addr) { return word(bank, addr); }, bench_.model().config(), x.feat, expected,
                &counts_);
    for (int c = 0; c < gv::kClasses; ++c) {
      if (x.scores[c] != expected[c]) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "tree check: event %u (tag 0x%04x, bank %d) score %d is %d in the model, %d from the tables", x.number,
                      x.tag, x.bank, c, x.scores[c], expected[c]);
        bench_.fail(text);
      }
    }
    ++counts_.events;
  }

  Bench&     bench_;
  std::string mode_;
  NodeCounts counts_;
};

// =============================================================================
// Dispatch
// =============================================================================

bool runObliqueTest(Bench& bench) {
  const std::string& name = bench.options().test;
  if (name == "edge_last_tree") return testEdgeLastTree(bench), true;
  if (name == "edge_node_words") return testEdgeNodeWords(bench), true;
  return false;
}

}  // namespace gvtb

#endif
