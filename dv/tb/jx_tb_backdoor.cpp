// ============================================================================
// jx_tb_backdoor.cpp : bit flips in stored cell words
// ============================================================================

#include "jx_tb_backdoor.h"

#include "verilated_syms.h"

namespace tb {

namespace {

uint32_t level(const VerilatedVar* var) {
  const void* data = var->datap();
  switch (var->vltype()) {
    case VLVT_UINT8: return *static_cast<const uint8_t*>(data);
    case VLVT_UINT16: return *static_cast<const uint16_t*>(data);
    case VLVT_UINT32: return *static_cast<const uint32_t*>(data);
    default: return 0;
  }
}

bool narrow(const VerilatedVar* var) {
  return var && (var->vltype() == VLVT_UINT8 || var->vltype() == VLVT_UINT16 || var->vltype() == VLVT_UINT32);
}

}  // namespace

// ----------------------------------------------------------------------------
// RAM lookup
// ----------------------------------------------------------------------------
std::string Backdoor::name(Store store, int unit, int bank) const {
  std::string path = std::string(env_.top_name()) + ".jx_top.";
  switch (store) {
    case Store::kInput: path += "g_port[" + std::to_string(unit) + "].u_ibm"; break;
    case Store::kMiddle: path += "g_mid[" + std::to_string(unit) + "].u_mid_buf"; break;
    case Store::kOutput: return path + "g_out[" + std::to_string(unit) + "].u_output.g_bank[" +
                                std::to_string(bank) + "].u_bank";
  }
  return path + ".g_bank[" + std::to_string(bank) + "].u_ram";
}

uint32_t Backdoor::source(Store store, int unit) {
  switch (store) {
    case Store::kInput: return kEccTargetInput + static_cast<uint32_t>(unit);
    case Store::kMiddle: return kEccTargetMid + static_cast<uint32_t>(unit);
    case Store::kOutput: return kEccTargetOutput + static_cast<uint32_t>(unit);
  }
  return 0;
}

Backdoor::Backdoor(Env& env) : env_(env), rams_(static_cast<size_t>(3 * kPorts * 4)) {
  const Store stores[] = {Store::kInput, Store::kMiddle, Store::kOutput};
  for (Store store : stores) {
    for (int unit = 0; unit < kPorts; ++unit) {
      for (int bank = 0; bank < 4; ++bank) {
        std::string path = name(store, unit, bank);
        const VerilatedScope* scope = env.context()->scopeFind(path.c_str());
        VerilatedVar* mem = scope ? scope->varFind("mem") : nullptr;
        Ram& r = ram(store, unit, bank);
        r.ce = scope ? scope->varFind("ce") : nullptr;
        r.we = scope ? scope->varFind("we") : nullptr;
        r.addr = scope ? scope->varFind("addr") : nullptr;
        bool shaped = mem && mem->vltype() == VLVT_WDATA && mem->udims() == 1 &&
                      mem->entSize() == static_cast<uint32_t>(kWordWords * 4) &&
                      mem->unpackedRanges().front().elements() == kStoreCells;
        if (!shaped || !narrow(r.ce) || !narrow(r.we) || !narrow(r.addr)) {
          if (missing_.empty()) missing_ = path + " has no public mem, ce, we and addr of the expected shape";
          continue;
        }
        r.mem = static_cast<uint32_t*>(mem->datap());
      }
    }
  }
  env_.edge_hook = [this] { before_edge(); };
}

Backdoor::~Backdoor() { env_.edge_hook = nullptr; }

WordFlip* Backdoor::arm(Store store, int unit, int bank, const std::vector<int>& bits) {
  if (!available()) {
    env_.error("backdoor: " + missing_);
    return nullptr;
  }
  WordFlip f;
  f.store = store;
  f.unit = unit;
  f.bank = bank;
  f.bits = bits;
  flips_.push_back(f);
  return &flips_.back();
}

// Every armed flip has hit its word
bool Backdoor::idle() const {
  for (const WordFlip& f : flips_) {
    if (!f.flipped) return false;
  }
  return true;
}

// ----------------------------------------------------------------------------
// Edge hook
// ----------------------------------------------------------------------------
// The port levels seen here are those of the coming edge. A write seen at
// one edge has stored its word by the next call, which flips it before any
// read of that edge.
void Backdoor::before_edge() {
  for (WordFlip& f : flips_) {
    if (f.rewritten) continue;
    Ram& r = ram(f.store, f.unit, f.bank);
    if (f.entry >= 0 && !f.flipped) {
      uint32_t* word = r.mem + static_cast<size_t>(f.entry) * kWordWords;
      for (int bit : f.bits) word[bit / 32] ^= 1u << (bit % 32);
      f.flipped = true;
    }
    if (!level(r.ce)) continue;
    int addr = static_cast<int>(level(r.addr));
    bool write = level(r.we) != 0;
    if (f.entry < 0) {
      if (write) {
        f.entry = addr;
        f.write_cycle = env_.cycle() + 1;
      }
    } else if (f.flipped && addr == f.entry) {
      if (write) {
        f.rewritten = true;
      } else if (++f.reads == 1) {
        f.first_read_cycle = env_.cycle() + 1;
      }
    }
  }
}

}  // namespace tb
