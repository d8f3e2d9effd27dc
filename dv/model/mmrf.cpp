// -----------------------------------------------------------------------------
// mmrf.cpp : MMRF access, legality and AXI template stimulus
// -----------------------------------------------------------------------------

#include <algorithm>
#include <cstdio>

#include "keys.h"
#include "model.h"
#include "units.h"

namespace mvd {

namespace {

uint32_t bits(uint32_t word, int high, int low) {
  return (word >> low) & ((1u << (high - low + 1)) - 1);
}

constexpr uint32_t AXI_TMEM = 0x80000;

// Matrix, index and direction of one MMRF operation of a slot
struct MmrfAccess {
  bool present = false;
  bool read = false;
  uint32_t matrix = 0;
  uint32_t index = 0;
};

MmrfAccess mmrf_access(int slot, uint32_t word) {
  MmrfAccess access;
  uint32_t op = word >> 26;
  if (slot < 6 && (op == 0x18 || op == 0x19)) {
    access.present = true;
    access.read = op == 0x18;
    access.matrix = bits(word, 10, 7);
    access.index = op == 0x18 ? bits(word, 16, 13) : bits(word, 21, 18);
  } else if (slot >= 6 && (op == 0x03 || op == 0x04)) {
    access.present = true;
    access.read = op == 0x04;
    access.matrix = bits(word, 24, 21);
    access.index = bits(word, 20, 17);
  }
  return access;
}

}  // namespace

// =============================================================================
// Geometry
// =============================================================================

int Model::mmrf_order() const { return lanes_ >> std::min<uint32_t>(vis_.mcfg, 2); }

// Physical row and column of the word that each lane reaches
void Model::mmrf_places(int matrix, int index, bool column, int *rows, int *columns) const {
  int order = mmrf_order();
  int block_row = matrix / (lanes_ / order);
  for (int lane = 0; lane < lanes_; ++lane) {
    if (column) {
      rows[lane] = block_row * order + lane % order;
      columns[lane] = (lane / order) * order + index;
    } else {
      rows[lane] = block_row * order + index;
      columns[lane] = lane;
    }
  }
}

// =============================================================================
// Reads and writes
// =============================================================================

const uint8_t *Model::read_mmrf(int matrix, int index, bool column) {
  check_read(K_CSR + 0x00B);
  int rows[LANES_MAX], columns[LANES_MAX];
  mmrf_places(matrix, index, column, rows, columns);

  bool in_flight = false;
  bool undefined = false;
  std::fill(mmrf_bytes_, mmrf_bytes_ + VLEN_MAX, 0);
  for (int lane = 0; lane < lanes_; ++lane) {
    in_flight |= pending_on(K_MMRF + 16 * rows[lane] + columns[lane], false);
    undefined |= !vis_.mmrf_defined[rows[lane]][columns[lane]];
    uint32_t value = vis_.mmrf[rows[lane]][columns[lane]];
    for (int k = 0; k < 4; ++k) mmrf_bytes_[4 * lane + k] = uint8_t(value >> (8 * k));
  }

  char name[32];
  std::snprintf(name, sizeof name, "m%d.%c%d", matrix, column ? 'c' : 'r', index);
  if (in_flight) error(std::string("in-flight read of MMRF ") + name);
  if (undefined) error(std::string("read of undefined MMRF words of ") + name);
  return mmrf_bytes_;
}

void Model::write_mmrf(int matrix, int index, bool column, const uint8_t *bytes) {
  check_read(K_CSR + 0x00B);
  int rows[LANES_MAX], columns[LANES_MAX];
  mmrf_places(matrix, index, column, rows, columns);

  Write write;
  write.vis = issue_ + 6;
  write.commit = issue_ + 6;
  std::vector<int> places;
  std::vector<uint32_t> values;
  for (int lane = 0; lane < lanes_; ++lane) {
    write.keys.push_back(K_MMRF + 16 * rows[lane] + columns[lane]);
    places.push_back(16 * rows[lane] + columns[lane]);
    values.push_back(lane_word(bytes, lane));
  }
  write.apply = [places, values](Arch &state) {
    for (size_t k = 0; k < places.size(); ++k) {
      state.mmrf[places[k] / 16][places[k] % 16] = values[k];
      state.mmrf_defined[places[k] / 16][places[k] % 16] = true;
    }
  };

  std::string text;
  char pair[4];
  for (int k = VLEN_MAX - 1; k >= 0; --k) {
    std::snprintf(pair, sizeof pair, "%02x", k < vbytes_ ? bytes[k] : 0);
    text += pair;
  }
  char head[16];
  std::snprintf(head, sizeof head, "X %x %x %x ", column ? 1 : 0, matrix, index);
  write.event = head + text;
  emit(std::move(write));
}

// =============================================================================
// Legality
// =============================================================================

uint32_t Model::mmrf_cause(const uint32_t *slots) {
  int order = mmrf_order();
  uint32_t blocks = uint32_t(lanes_ / order);
  int reads = 0;
  bool illegal = false;

  for (int slot = 4; slot < 8; ++slot) {
    uint32_t word = slots[slot];
    MmrfAccess access = mmrf_access(slot, word);
    if (access.present) {
      reads += access.read;
      if (access.index >= uint32_t(order) || access.matrix >= blocks * blocks) illegal = true;
      if (slot < 6 && (bits(word, 4, 1) != 0 || bits(word, 6, 5) != 0 || bits(word, 25, 23) != 0))
        illegal = true;
    }
    if (slot < 6 && (word >> 26) == 0x17 && bits(word, 4, 0) > 2) illegal = true;
  }
  if (reads > 2) illegal = true;
  return illegal ? TRAP_ILLEGAL : TRAP_NONE;
}

// =============================================================================
// AXI template stimulus
// =============================================================================

// A core access of a template inside the window of an AXI stimulus access to
// it has no defined order, so the model reports it. A core read meets only
// AXI writes, and a vtm.wr meets both, from its issue to its commit.
bool Model::template_guarded(int index, bool write) {
  int64_t last = issue_ + (write ? 4 : 0);
  for (const AxiEvent &access : axi_events_) {
    if (!access.write && !write) continue;
    if (last < access.cycle || issue_ > access.cycle + AXI_STIM_WINDOW) continue;
    int first_index = int((access.address - AXI_TMEM) / TEMPLATE_STRIDE);
    int last_index = int((access.address + 8 * access.beats - 1 - AXI_TMEM) / TEMPLATE_STRIDE);
    if (index < first_index || index > last_index) continue;
    char text[96];
    std::snprintf(text, sizeof text, "template %d meets the AXI %s of cycle %lld", index,
                  access.write ? "write" : "read", (long long)access.cycle);
    error(text);
    return true;
  }
  return false;
}

// An AXI write takes effect at its stimulus cycle, and a read is logged with
// the contents of that cycle, because no core access may fall in the window
void Model::exec_axi_events() {
  for (const AxiEvent &access : axi_events_) {
    if (access.cycle != cycle_) continue;
    char head[64];
    std::snprintf(head, sizeof head, "cycle %lld: ", (long long)cycle_);

    for (int beat = 0; beat < access.beats; ++beat) {
      uint32_t address = access.address + 8 * uint32_t(beat);
      uint32_t index = (address - AXI_TMEM) / TEMPLATE_STRIDE;
      uint32_t offset = (address - AXI_TMEM) % TEMPLATE_STRIDE;

      if (access.write) {
        for (const Write &write : pending_) {
          if (write.ready <= cycle_) continue;
          if (std::find(write.keys.begin(), write.keys.end(), K_TMEM + int(index)) !=
              write.keys.end()) {
            errors_.push_back({cycle_, head + std::string("AXI write meets a vtm.wr in flight")});
            break;
          }
        }
        if (offset >= uint32_t(TEMPLATE_BYTES)) continue;
        for (Arch *state : {&vis_, &com_}) {
          for (int k = 0; k < 8; ++k) {
            state->tmem[index][offset + k] = uint8_t(access.words[beat] >> (8 * k));
            state->tmem_defined[index][offset + k] = true;
          }
        }
        continue;
      }

      uint64_t word = 0;
      bool undefined = false;
      for (int k = 0; k < 8 && offset < uint32_t(TEMPLATE_BYTES); ++k) {
        word |= uint64_t(com_.tmem[index][offset + k]) << (8 * k);
        undefined |= !com_.tmem_defined[index][offset + k];
      }
      if (undefined)
        errors_.push_back({cycle_, head + std::string("AXI read of undefined template bytes")});
      char text[48];
      std::snprintf(text, sizeof text, "Y %08x %016llx", address, (unsigned long long)word);
      log(cycle_, text);
    }
  }
}

}  // namespace mvd
