// -----------------------------------------------------------------------------
// scalar.cpp : S0, S1, SLS and CTL slots and the CSRs
// -----------------------------------------------------------------------------

#include <cstdio>

#include "arith.h"
#include "keys.h"
#include "model.h"
#include "units.h"

namespace mvd {

namespace {

uint32_t bits(uint32_t word, int high, int low) {
  return (word >> low) & ((1u << (high - low + 1)) - 1);
}

}  // namespace

// =============================================================================
// Scalar compute
// =============================================================================

void Model::exec_scalar(int slot, uint32_t word) {
  if (word == 0 || !slot_predicate(word)) return;
  uint32_t op = bits(word, 31, 26);
  int rd = int(bits(word, 21, 16));
  int rs1 = int(bits(word, 15, 10));
  int rs2 = int(bits(word, 9, 4));
  int fn = int(bits(word, 3, 0));
  uint32_t imm10 = uint32_t(sext(bits(word, 9, 0), 10));
  uint32_t imm16 = bits(word, 15, 0);
  (void)slot;

  switch (op) {
    case 0x01: {
      uint32_t a = read_sreg(rs1);
      uint32_t b = (fn == 14 || fn == 15) ? 0 : read_sreg(rs2);
      write_sreg(rd, salu(fn, a, b), 1);
      break;
    }
    case 0x02: write_sreg(rd, read_sreg(rs1) + imm10, 1); break;
    case 0x03: write_sreg(rd, read_sreg(rs1) & imm10, 1); break;
    case 0x04: write_sreg(rd, read_sreg(rs1) | imm10, 1); break;
    case 0x05: write_sreg(rd, read_sreg(rs1) ^ imm10, 1); break;
    case 0x06: write_sreg(rd, salu(5, read_sreg(rs1), imm10 & 31), 1); break;
    case 0x07: write_sreg(rd, salu(6, read_sreg(rs1), imm10 & 31), 1); break;
    case 0x08: write_sreg(rd, salu(7, read_sreg(rs1), imm10 & 31), 1); break;
    case 0x09: write_sreg(rd, uint32_t(sext(imm16, 16)), 1); break;
    case 0x0A: write_sreg(rd, (imm16 << 16) | (read_sreg(rd) & 0xFFFF), 1); break;
    case 0x0B: write_pred(rd & 7, scmp(rd >> 3, read_sreg(rs1), read_sreg(rs2))); break;
    case 0x0C: write_pred(rd & 7, scmp(rd >> 3, read_sreg(rs1), imm10)); break;
    case 0x0D: {
      bool a = read_pred(rs1 & 7);
      bool b = read_pred(rs2 & 7);
      bool result = fn == 0 ? (a && b) : fn == 1 ? (a || b) : fn == 2 ? (a != b) : (a && !b);
      write_pred(rd & 7, result);
      break;
    }
    case 0x0E: {
      uint32_t a = read_sreg(rs1);
      uint32_t b = read_sreg(rs2);
      uint32_t accumulate = (fn == 1 || fn == 2) ? read_sreg(rd) : 0;
      write_sreg(rd, smac(fn, accumulate, a, b), 3);
      break;
    }
    case 0x0F: push_bcq(read_sreg(rs1), 4); break;
    default: break;
  }
}

// =============================================================================
// Scalar load and store
// =============================================================================

void Model::exec_sls(uint32_t word) {
  if (word == 0 || !slot_predicate(word)) return;
  uint32_t op = bits(word, 31, 26);
  int rd = int(bits(word, 21, 16));
  int rs1 = int(bits(word, 15, 10));
  int rs2 = int(bits(word, 9, 4));
  int fn = int(bits(word, 3, 0));
  uint32_t imm10 = uint32_t(sext(bits(word, 9, 0), 10));

  uint32_t base_op = op;
  bool post_modify = op >= 0x09 && op <= 0x10;
  if (post_modify) base_op = op - 8;

  int size = 0;
  bool is_signed = false;
  bool store = false;
  uint32_t address = 0;
  if (op == 0x11 || op == 0x12) {
    store = op == 0x12;
    static const int sizes[] = {1, 1, 2, 2, 4};
    size = sizes[fn];
    is_signed = fn == 0 || fn == 2;
    address = read_sreg(rs1) + read_sreg(rs2);
  } else {
    static const int sizes[] = {0, 1, 1, 2, 2, 4, 1, 2, 4};
    size = sizes[base_op];
    is_signed = base_op == 0x01 || base_op == 0x03;
    store = base_op >= 0x06;
    uint32_t base = read_sreg(rs1);
    address = post_modify ? base : base + imm10;
    if (post_modify) write_sreg(rs1, base + imm10, 1);
  }

  if (address & uint32_t(size - 1)) {
    precise_cause_ = precise_cause_ ? precise_cause_ : TRAP_DMEM_ALIGN;
    precise_tval_ = address;
    return;
  }
  if (address >= DMEM_BYTES) {
    precise_cause_ = precise_cause_ ? precise_cause_ : TRAP_DMEM_RANGE;
    precise_tval_ = address;
    return;
  }
  dmem_access(address, size, store);

  if (store) {
    uint32_t data = read_sreg(rd);
    if (size < 4) data &= (1u << (8 * size)) - 1;
    Write write;
    write.vis = issue_ + 3;
    write.commit = issue_ + 4;
    for (int k = 0; k < size; ++k) write.keys.push_back(K_DMEM + int(address) + k);
    write.apply = [address, size, data](Arch &state) {
      for (int k = 0; k < size; ++k) {
        state.dmem[address + k] = uint8_t(data >> (8 * k));
        state.dmem_defined[address + k] = 1;
      }
    };
    char text[32];
    std::snprintf(text, sizeof text, "D %04x %x %08x", address, size, data);
    write.event = text;
    emit(std::move(write));
    return;
  }

  uint32_t value = 0;
  bool undefined = false;
  for (int k = 0; k < size; ++k) {
    check_read(K_DMEM + int(address) + k);
    undefined |= !vis_.dmem_defined[address + k];
    value |= uint32_t(vis_.dmem[address + k]) << (8 * k);
  }
  if (undefined) {
    char text[48];
    std::snprintf(text, sizeof text, "load of undefined DMEM bytes at 0x%04x", address);
    error(text);
  }
  if (is_signed) value = uint32_t(sext(value, 8 * size));
  write_sreg(rd, value, 3);
}

// =============================================================================
// CSRs
// =============================================================================

uint32_t Model::read_csr(uint32_t number) {
  check_read(K_CSR + int(number));
  if (number >= 0x008 && number <= 0x00A && issue_ <= bfp_csr_commit_[number - 0x008])
    error("csrr of " + key_name(K_CSR + int(number)) + " within 5 cycles of its write");
  const Arch &s = vis_;
  if (number >= CSR_CNT_CTRL && number < CSR_CNT_END) return counters_read(number);
  if (dma_csr(number)) return dma_csr_read(number);
  if (number >= 0x200 && number < 0x300) return read_irq_csr(number);
  if (number >= 0x040 && number < 0x068) {
    int field = int(number - 0x040) / 8;
    return s.va[field][(number - 0x040) % 8];
  }
  switch (number) {
    case 0x000: return status_value();
    case 0x001: return s.epc;
    case 0x002: return s.estatus;
    case 0x003: return s.eseq;
    case 0x004: return s.cause;
    case 0x005: return s.tval;
    case 0x006: return s.ivec;
    case 0x007: return s.tvec;
    case 0x008: return s.bexp;
    case 0x009: return s.scale[0];
    case 0x00A: return s.scale[1];
    case 0x00B: return s.mcfg;
    case 0x00C: {
      int taken = 0;
      for (const Write &write : packet_writes_) taken += write.ready == -1;
      return uint32_t(s.bcq.size()) - uint32_t(taken);
    }
    case 0x00D: return pop_bcq();
    case 0x00E:
      error("CYCLE_LO counts from reset, which the model cannot place");
      return 0;
    case 0x00F:
      // Reset, the load and the run of a test take far fewer than 2^32 cycles
      if (cycle_ >= (int64_t(1) << 31)) error("CYCLE_HI read after 2^31 cycles of the run");
      return 0;
    case 0x010: return s.loop[0].start;
    case 0x011: return s.loop[0].end;
    case 0x012: return s.loop[0].count | (s.loop[0].active ? 1u << 16 : 0);
    case 0x013: return s.loop[1].start;
    case 0x014: return s.loop[1].end;
    case 0x015: return s.loop[1].count | (s.loop[1].active ? 1u << 16 : 0);
    default: return 0;
  }
}

void Model::write_csr(uint32_t number, uint32_t value) {
  if (dma_csr(number)) dma_csr_write(number, value);
  if (number >= 0x200 && number < 0x300) {
    write_irq_csr(number, value);
    return;
  }
  if (number >= CSR_CNT_CTRL && number < CSR_CNT_END) {
    counters_csr_write(number, value);
    return;
  }
  if (number == 0x00D) {
    push_bcq(value, 4);
    char text[32];
    std::snprintf(text, sizeof text, "C %03x %08x", number, value);
    packet_writes_.back().event = text;
    return;
  }
  if (number >= 0x010 && number <= 0x015) {
    int lid = number >= 0x013 ? 1 : 0;
    uint32_t field = (number - 0x010) % 3;
    const Loop &loop = vis_.loop[lid];
    bool active_after = field == 2 ? ((value >> 16) & 1) : loop.active;
    if (loop.active || active_after) {
      lp_csr_issue_[lid] = issue_;
      lp_csr_ends_[lid][0] = loop.end;
      lp_csr_ends_[lid][1] = field == 1 ? (value & PC_MASK) : loop.end;
    }
  }
  if (number >= 0x040 && number < 0x068 && seq_.busy && !seq_.suspended)
    error("csrw of a VAGU register while a kernel runs");
  if (number >= 0x008 && number <= 0x00A) bfp_csr_commit_[number - 0x008] = issue_ + 4;
  Write write;
  write.vis = issue_ + ((number >= 0x040 && number < 0x068) ? 1 : 4);
  write.commit = issue_ + 4;
  write.keys = {K_CSR + int(number)};
  if (number == 0x000) write.status_ie = int(value & 1u);
  if (number >= 0x010 && number <= 0x012) write.keys.push_back(K_LOOP + 0);
  if (number >= 0x013 && number <= 0x015) write.keys.push_back(K_LOOP + 1);

  write.apply = [number, value](Arch &s) {
    if (number >= 0x040 && number < 0x068) {
      int field = int(number - 0x040) / 8;
      s.va[field][(number - 0x040) % 8] = value & (field == VA_MODE ? 3u : 0x3FFFFu);
      return;
    }
    switch (number) {
      case 0x000: s.status = (s.status & ~1u) | (value & 1u); break;
      case 0x001: s.epc = value & PC_MASK; break;
      case 0x002: s.estatus = value & 0x1F; break;
      case 0x003: s.eseq = value & 0x3FFFFFFF; break;
      case 0x006: s.ivec = value & PC_MASK; break;
      case 0x007: s.tvec = value & PC_MASK; break;
      case 0x008: s.bexp = value; break;
      case 0x009: s.scale[0] = value & 3; break;
      case 0x00A: s.scale[1] = value & 3; break;
      case 0x010: s.loop[0].start = value & PC_MASK; break;
      case 0x011: s.loop[0].end = value & PC_MASK; break;
      case 0x012:
        s.loop[0].count = value & 0xFFFF;
        s.loop[0].active = (value >> 16) & 1;
        break;
      case 0x013: s.loop[1].start = value & PC_MASK; break;
      case 0x014: s.loop[1].end = value & PC_MASK; break;
      case 0x015:
        s.loop[1].count = value & 0xFFFF;
        s.loop[1].active = (value >> 16) & 1;
        break;
      default: break;
    }
  };
  char text[32];
  std::snprintf(text, sizeof text, "C %03x %08x", number, value);
  write.event = text;
  emit(std::move(write));
}

// =============================================================================
// Control
// =============================================================================

void Model::exec_ctl(uint32_t word) {
  if ((word >> 26) == 0x0D || (word >> 26) == 0x0E) {
    exec_trigger(word);
    return;
  }
  if (word == 0 || !slot_predicate(word)) return;
  uint32_t op = bits(word, 31, 26);
  int rd = int(bits(word, 21, 16));
  uint32_t target = bits(word, 10, 0);

  switch (op) {
    case 0x01:
      branch_taken_ = true;
      branch_target_ = target;
      break;
    case 0x02:
      write_sreg(rd, (issue_pc_ + 1) & PC_MASK, 1);
      branch_taken_ = true;
      branch_target_ = target;
      break;
    case 0x03:
      branch_taken_ = true;
      branch_target_ = read_sreg(int(bits(word, 15, 10))) & PC_MASK;
      break;
    case 0x04: {
      int lid = int(bits(word, 21, 21));
      bool immediate = bits(word, 20, 20);
      check_loop_rules(lid, false, issue_pc_);
      uint32_t start = (issue_pc_ + bits(word, 19, 16)) & PC_MASK;
      uint32_t end = (issue_pc_ + bits(word, 15, 6)) & PC_MASK;
      uint32_t count = immediate ? bits(word, 5, 0) : (read_sreg(int(bits(word, 5, 0))) & 0xFFFF);
      Loop loop;
      loop.start = start;
      loop.end = end;
      loop.count = count;
      loop.active = true;
      Write write;
      write.vis = issue_ + 3;
      write.commit = issue_ + 4;
      write.keys = {K_LOOP + lid};
      write.apply = [lid, loop](Arch &s) { s.loop[lid] = loop; };
      emit(std::move(write));
      break;
    }
    case 0x05: write_sreg(rd, read_csr(bits(word, 11, 0)), 1); break;
    case 0x06: write_csr(bits(word, 11, 0), read_sreg(rd)); break;
    case 0x07: halt_request_ = true; break;
    case 0x08: exec_rti(); break;
    case 0x09:
    case 0x0A:
    case 0x0B:
    case 0x0C:
    case 0x0F: exec_coupling(word); break;
    default: break;
  }
}

}  // namespace mvd
