// Top-level cells and traffic generators

#pragma once

#include <algorithm>
#include <array>
#include <bit>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "emb_model.h"

namespace tb {

using Cell = std::array<uint8_t, emb::kCellBytes>;

// What a cell is meant to exercise
enum class CellKind { kGood, kCrc, kDest, kMulticast, kShort, kLong };

struct CellDesc {
  uint64_t id = 0;
  int input = 0;
  int output = 0;
  int cls = 0;
  uint64_t flow_seq = 0;
  CellKind kind = CellKind::kGood;
  int short_beats = 0;  // kShort: beats sent, tlast on the last one (1 to 7)
  int extra_beats = 0;  // kLong: beats after beat 7, tlast on the last one
};

// Mix a 64-bit value (splitmix64 finalizer)
inline uint64_t mix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

// Compute zlib-compatible CRC-32
inline uint32_t crc32(const uint8_t* data, size_t length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t n = 0; n < length; ++n) {
    crc ^= data[n];
    for (int bit = 0; bit < 8; ++bit) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return ~crc;
}

// Build the bytes of a cell from its descriptor
inline Cell make_cell(const CellDesc& desc, int num_ports) {
  Cell cell{};
  uint64_t user = mix64(desc.id ^ 0x5A5A0000ull);
  uint8_t type = desc.kind == CellKind::kMulticast ? 1 : 0;
  uint8_t reserved = static_cast<uint8_t>(user & 0x1F);
  cell[0] = static_cast<uint8_t>(type | (desc.cls << 1) | (reserved << 3));
  int dest = desc.output;
  if (desc.kind == CellKind::kDest) dest = num_ports + static_cast<int>(user % (256 - num_ports));
  cell[1] = static_cast<uint8_t>(dest);
  for (int k = 2; k < 12; ++k) cell[k] = static_cast<uint8_t>(mix64(user + k) >> 8);

  // Clear the bitmap of a kMulticast cell, a destination error with or without multicast
  if (desc.kind == CellKind::kMulticast) std::fill_n(cell.begin() + 4, 4, 0);
  uint32_t crc = crc32(cell.data(), 12);
  if (desc.kind == CellKind::kCrc) crc ^= 1u << (user % 32);
  for (int k = 0; k < 4; ++k) cell[12 + k] = static_cast<uint8_t>(crc >> (8 * k));
  for (int k = 0; k < 8; ++k) cell[16 + k] = static_cast<uint8_t>(desc.id >> (8 * k));
  for (int k = 24; k < emb::kCellBytes; k += 8) {
    uint64_t word = mix64(desc.id * 0x100 + k);
    for (int b = 0; b < 8; ++b) cell[k + b] = static_cast<uint8_t>(word >> (8 * b));
  }
  return cell;
}

// Read the id that make_cell placed in the payload
inline uint64_t cell_id(const Cell& cell) {
  uint64_t id = 0;
  for (int k = 0; k < 8; ++k) id |= static_cast<uint64_t>(cell[16 + k]) << (8 * k);
  return id;
}

// Number of beats a descriptor puts on the wire
inline int wire_beats(const CellDesc& desc) {
  if (desc.kind == CellKind::kShort) return desc.short_beats;
  if (desc.kind == CellKind::kLong) return 8 + desc.extra_beats;
  return 8;
}

enum class Pattern { kUniform, kNonuniform, kBursty };

inline const char* pattern_name(Pattern pattern) {
  switch (pattern) {
    case Pattern::kUniform: return "uniform";
    case Pattern::kNonuniform: return "nonuniform";
    default: return "bursty";
  }
}

struct TrafficConfig {
  Pattern pattern = Pattern::kUniform;
  double load = 0.5;
  double w = 0.6;
  double burst_mean = 10.0;
  std::array<double, emb::kClasses> class_weight{1.0, 0.0, 0.0, 0.0};
  double multicast = 0.0;  // fraction of arrivals that are multicast
  int fanout_min = 2;
  int fanout_max = 4;
};

// Per-slot arrival decisions for every input
class Generator {
 public:
  Generator(const TrafficConfig& config, int num_ports, uint64_t seed)
      : config_(config), num_ports_(num_ports), rng_(seed), state_(num_ports) {}

  // Decide whether input i gets a cell this slot, and its output and class
  bool next(int input, int& output, int& cls) {
    uint32_t bitmap = 0;
    return next(input, output, cls, bitmap);
  }

  // The same, with a destination bitmap that is nonzero for a multicast cell. A multicast
  // cell's bitmap always holds the output the traffic model chose.
  bool next(int input, int& output, int& cls, uint32_t& bitmap) {
    bitmap = 0;
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    std::uniform_int_distribution<int> any_port(0, num_ports_ - 1);
    bool arrive = false;
    switch (config_.pattern) {
      case Pattern::kUniform:
        arrive = unit(rng_) < config_.load;
        output = any_port(rng_);
        break;
      case Pattern::kNonuniform:
        arrive = unit(rng_) < config_.load;
        output = unit(rng_) < config_.w ? input : any_port(rng_);
        break;
      case Pattern::kBursty: {
        BurstState& state = state_[input];
        if (state.remaining == 0) {
          if (state.off > 0) {
            --state.off;
            return false;
          }
          // Start a geometric burst of mean burst_mean to one output
          double stop = 1.0 / config_.burst_mean;
          state.remaining = 1;
          while (unit(rng_) >= stop) ++state.remaining;
          state.output = any_port(rng_);
        }
        arrive = true;
        output = state.output;
        if (--state.remaining == 0) {
          // Draw the idle gap so that the mean load is config_.load
          double mean_off = config_.burst_mean * (1.0 - config_.load) / config_.load;
          double keep = mean_off / (1.0 + mean_off);
          state.off = 0;
          while (unit(rng_) < keep) ++state.off;
        }
        break;
      }
    }
    if (!arrive) return false;
    cls = pick_class();
    if (config_.multicast > 0 && unit(rng_) < config_.multicast) bitmap = pick_fanout(output);
    return true;
  }

 private:
  struct BurstState {
    int remaining = 0;
    int off = 0;
    int output = 0;
  };

  // Draw a fanout set of fanout_min to fanout_max outputs that contains output
  uint32_t pick_fanout(int output) {
    int low = std::clamp(config_.fanout_min, 1, num_ports_);
    int high = std::clamp(config_.fanout_max, low, num_ports_);
    int fanout = std::uniform_int_distribution<int>(low, high)(rng_);
    uint32_t bitmap = 1u << output;
    std::uniform_int_distribution<int> any_port(0, num_ports_ - 1);
    while (std::popcount(bitmap) < fanout) bitmap |= 1u << any_port(rng_);
    return bitmap;
  }

  int pick_class() {
    double total = 0;
    for (double weight : config_.class_weight) total += weight;
    double draw = std::uniform_real_distribution<double>(0.0, total)(rng_);
    for (int c = 0; c < emb::kClasses; ++c) {
      if (draw < config_.class_weight[c]) return c;
      draw -= config_.class_weight[c];
    }
    return emb::kClasses - 1;
  }

  TrafficConfig config_;
  int num_ports_;
  std::mt19937_64 rng_;
  std::vector<BurstState> state_;
};

}  // namespace tb
