// =============================================================================
// preload.h : table words written straight into the SRAM macro models
// =============================================================================

#ifndef GV_TB_PRELOAD_H
#define GV_TB_PRELOAD_H

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <iterator>
#include <map>
#include <regex>
#include <string>
#include <vector>

#include "apb.h"
#include "model/gv_model.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace gvtb {

// Tables of a lane held in RAM: the sibling pairs of levels 3 to 5, then the
// leaf rows. A pair word is {right, left} of two 58-bit nodes {dflt, fa, fb,
// wa, wb, threshold}, in the order of the lane tables' node type.
class RamPreload {
 public:
  static constexpr int kTables        = 4;
  static constexpr int kLeafTable     = 3;
  static constexpr int kFirstLevel    = 3;
  static constexpr int kNodeBits      = 58;
  static constexpr int kPairBits      = 2 * kNodeBits;
  static constexpr int kLeafBits      = 32;
  static constexpr int kWordChunks    = 8;

  // Node fields, lowest bit within a node
  static constexpr int kThresholdLow  = 0;
  static constexpr int kThresholdBits = 25;
  static constexpr int kWeightBLow    = 25;
  static constexpr int kWeightALow    = 33;
  static constexpr int kFeatureBLow   = 41;
  static constexpr int kFeatureALow   = 49;
  static constexpr int kDefaultBit    = 57;
  static constexpr int kFieldBits     = 8;

  using Bits = std::array<uint32_t, kWordChunks>;

  // Where a table word is stored
  struct Place {
    int      lane      = 0;
    int      table     = 0;
    uint32_t addr      = 0;
    bool     right     = false;
    bool     threshold = false;
  };

  RamPreload(VerilatedContext* context, int lanes) : lanes_(lanes), tables_(size_t(lanes) * 2 * kTables) {
    findMacros(context);
    if (error_.empty() && macros_ == 0) error_ = "no public macro arrays (ASAP7 RAM models and preload.vlt)";
    if (error_.empty()) checkTiling();
  }

  const std::string& error() const { return error_; }
  int macros() const { return macros_; }

  // Lane table RAM word of a table word, or false for a word kept in flops
  bool locate(uint32_t word, Place* place) const {
    if (word < gv::kLaneBlock0 || word >= gv::kTableWords) return false;
    const uint32_t lane = (word - gv::kLaneBlock0) / gv::kLaneWords;
    const uint32_t offset = (word - gv::kLaneBlock0) % gv::kLaneWords;
    if (lane >= uint32_t(lanes_)) return false;
    place->lane = int(lane);
    if (offset >= gv::kLeafRow0 && offset < gv::kClassWord) {
      place->table = kLeafTable;
      place->addr = offset - gv::kLeafRow0;
      return true;
    }
    if (offset >= gv::kLeafRow0) return false;

    // Heap index h sits at level k with h + 1 = 2^k + n
    const uint32_t tree = offset / gv::kTreeWords;
    const uint32_t heap = (offset % gv::kTreeWords) / 2;
    if (heap >= gv::kHeapNodes) return false;
    int level = 0;
    while ((heap + 1) >> (level + 1)) ++level;
    if (level < kFirstLevel) return false;
    const uint32_t node = (tree << level) | (heap + 1 - (1u << level));
    place->table = level - kFirstLevel;
    place->addr = node >> 1;
    place->right = (node & 1) != 0;
    place->threshold = (offset & 1) != 0;
    return true;
  }

  // The bits that a window write of the word leaves in the bank's macros,
  // the other node of a pair kept. False for a word kept in flops.
  bool write(int bank, uint32_t word, uint32_t value) {
    Place place;
    if (!locate(word, &place)) return false;
    Table& table = tables_[index(place.lane, bank, place.table)];
    Bits bits = load(table, place.addr);
    uint32_t kept = value;
    if (place.table == kLeafTable) {
      setField(bits, 0, kLeafBits, value);
    } else if (place.threshold) {
      const int base = place.right ? kNodeBits : 0;
      setField(bits, base + kThresholdLow, kThresholdBits, value);
      setField(bits, base + kDefaultBit, 1, value >> 31);
      kept = value & window::kThresholdMask;
    } else {
      const int base = place.right ? kNodeBits : 0;
      setField(bits, base + kFeatureALow, kFieldBits, value);
      setField(bits, base + kFeatureBLow, kFieldBits, value >> 8);
      setField(bits, base + kWeightALow, kFieldBits, value >> 16);
      setField(bits, base + kWeightBLow, kFieldBits, value >> 24);
      kept = value & window::kSplitMask;
    }
    store(table, place.addr, bits);
    written_[place.table][word] = kept;
    ++words_;
    return true;
  }

  // Words written since the last sample and the value a window read returns,
  // taken in turn from every table and spread over its words
  std::vector<std::pair<uint32_t, uint32_t>> sample(int count, uint64_t seed) {
    std::vector<const std::map<uint32_t, uint32_t>*> filled;
    for (const auto& table : written_)
      if (!table.empty()) filled.push_back(&table);
    std::vector<std::pair<uint32_t, uint32_t>> picks;
    if (!filled.empty()) {
      const int slots = (count + int(filled.size()) - 1) / int(filled.size());
      for (int i = 0; i < count; ++i) {
        const auto& table = *filled[size_t(i) % filled.size()];
        const size_t slot = size_t(i) / filled.size();
        const size_t pick = (seed + slot * table.size() / size_t(slots)) % table.size();
        picks.push_back(*std::next(table.begin(), long(pick)));
      }
    }
    for (auto& table : written_) table.clear();
    words_ = 0;
    return picks;
  }

  // Words written since the last sample
  uint64_t wordsWritten() const { return words_; }

 private:
  struct Column {
    uint8_t* data   = nullptr;
    uint32_t stride = 0;
    int      width  = 0;
    int      low    = 0;
  };

  struct Table {
    uint32_t                         macro_depth = 0;
    int                              bits        = 0;
    std::vector<std::vector<Column>> rows;
  };

  static size_t index(int lane, int bank, int table) {
    return (size_t(lane) * 2 + size_t(bank)) * kTables + size_t(table);
  }

  static uint32_t tableDepth(int table) {
    const int level = table == kLeafTable ? gv::kLevels : table + kFirstLevel;
    return uint32_t(gv::kTreesPerLane) << (level - 1);
  }

  static void setField(Bits& bits, int low, int width, uint32_t value) {
    for (int i = 0; i < width; ++i) {
      const int b = low + i;
      bits[size_t(b / 32)] = (bits[size_t(b / 32)] & ~(1u << (b % 32))) | (((value >> i) & 1u) << (b % 32));
    }
  }

  static uint32_t bit(const Bits& bits, int b) { return (bits[size_t(b / 32)] >> (b % 32)) & 1u; }

  // Macro words are little-endian bit vectors of stride bytes, so every
  // Verilator word type copies the same way. Spare bits of the last column
  // read as zero, as the window write leaves them.
  Bits load(const Table& table, uint32_t addr) const {
    Bits bits{};
    const uint32_t word = addr % table.macro_depth;
    for (const Column& column : table.rows[addr / table.macro_depth]) {
      Bits macro{};
      std::memcpy(macro.data(), column.data + size_t(word) * column.stride, column.stride);
      for (int i = 0; i < column.width && column.low + i < table.bits; ++i)
        setField(bits, column.low + i, 1, bit(macro, i));
    }
    return bits;
  }

  void store(Table& table, uint32_t addr, const Bits& bits) {
    const uint32_t word = addr % table.macro_depth;
    for (const Column& column : table.rows[addr / table.macro_depth]) {
      Bits macro{};
      for (int i = 0; i < column.width && column.low + i < table.bits; ++i)
        setField(macro, i, 1, bit(bits, column.low + i));
      std::memcpy(column.data + size_t(word) * column.stride, macro.data(), column.stride);
    }
  }

  // ===========================================================================
  // Macro discovery
  // ===========================================================================

  // Macros of the lane tables by instance name, as the RAM wrapper places
  // them: row r holds table words r * depth and up, column c the word bits
  // from the sum of the widths of columns 0 to c - 1
  void findMacros(VerilatedContext* context) {
    static const std::regex name(
        R"(\.u_model_bank\.g_lane\[(\d+)\]\.u_tables\.(?:g_ram_level\[(\d+)\]\.g_bank\[(\d+)\]|g_leaf_bank\[(\d+)\])\.)"
        R"(u_ram\.g_macro\.g_row\[(\d+)\]\.g_column\[(\d+)\]\.g_\d+x\d+\.u_macro\.u_model$)");
    const VerilatedScopeNameMap* scopes = context->scopeNameMap();
    if (scopes == nullptr) {
      error_ = "the build exposes no scopes";
      return;
    }
    for (const auto& scope : *scopes) {
      std::cmatch match;
      if (!std::regex_search(scope.first, match, name)) continue;
      const int lane = std::stoi(match[1]);
      const bool leaf = !match[2].matched;
      const int table = leaf ? kLeafTable : std::stoi(match[2]) - kFirstLevel;
      const int bank = std::stoi(leaf ? match[4].str() : match[3].str());
      const size_t row = size_t(std::stoul(match[5]));
      const size_t column = size_t(std::stoul(match[6]));
      VerilatedVar* memory = scope.second->varFind("mem_r");
      if (memory == nullptr || memory->udims() != 1) {
        error_ = std::string(scope.first) + " has no public mem_r array";
        return;
      }
      if (lane >= lanes_ || bank > 1 || table < 0 || table >= kTables) {
        error_ = std::string("unexpected macro ") + scope.first;
        return;
      }
      Table& t = tables_[index(lane, bank, table)];
      const uint32_t depth = uint32_t(memory->elements(1));
      if (t.macro_depth != 0 && t.macro_depth != depth) {
        error_ = std::string(scope.first) + ": macros of two depths in one table";
        return;
      }
      t.macro_depth = depth;
      if (t.rows.size() <= row) t.rows.resize(row + 1);
      if (t.rows[row].size() <= column) t.rows[row].resize(column + 1);
      Column& c = t.rows[row][column];
      if (c.data != nullptr) {
        error_ = std::string(scope.first) + " found twice";
        return;
      }
      c.data = static_cast<uint8_t*>(memory->datap());
      c.stride = memory->entSize();
      c.width = int(memory->entBits());
      ++macros_;
    }
  }

  // Every word and bit of every table held by exactly one macro
  void checkTiling() {
    for (int lane = 0; lane < lanes_; ++lane) {
      for (int bank = 0; bank < 2; ++bank) {
        for (int table = 0; table < kTables; ++table) {
          Table& t = tables_[index(lane, bank, table)];
          t.bits = table == kLeafTable ? kLeafBits : kPairBits;
          const uint32_t depth = tableDepth(table);
          char where[64];
          std::snprintf(where, sizeof where, "lane %d bank %d table %d", lane, bank, table);
          if (t.macro_depth == 0 || t.rows.size() != (depth + t.macro_depth - 1) / t.macro_depth) {
            error_ = std::string(where) + ": rows do not cover the table";
            return;
          }
          for (auto& row : t.rows) {
            int low = 0;
            for (size_t c = 0; c < row.size(); ++c) {
              if (row[c].data == nullptr || row[c].width != t.rows[0][c].width ||
                  row[c].stride > sizeof(Bits)) {
                error_ = std::string(where) + ": a column is missing or differs between rows";
                return;
              }
              row[c].low = low;
              low += row[c].width;
            }
            if (low < t.bits || low - row.back().width >= t.bits) {
              error_ = std::string(where) + ": columns do not cover the word";
              return;
            }
          }
        }
      }
    }
  }

  int                                lanes_;
  std::vector<Table>                 tables_;
  std::map<uint32_t, uint32_t>       written_[kTables];
  std::string                        error_;
  int                                macros_ = 0;
  uint64_t                           words_  = 0;
};

}  // namespace gvtb

#endif
