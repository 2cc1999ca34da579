// ============================================================================
// jx_tb_backdoor.cpp : bit flips in stored cell words and list entries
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

uint64_t level64(const VerilatedVar* var) {
  if (var->vltype() == VLVT_UINT64) return *static_cast<const uint64_t*>(var->datap());
  return level(var);
}

bool scalar(const VerilatedVar* var) { return narrow(var) || (var && var->vltype() == VLVT_UINT64); }

// Instance path of a list register file inside its buffer
const char* list_path(List list) {
  switch (list) {
    case List::kInputDesc: return "u_desc_ram";
    case List::kInputLink: return "u_link_ram";
    case List::kInputRing0: return "g_ring_bank[0].u_ring_ram";
    case List::kInputRing1: return "g_ring_bank[1].u_ring_ram";
    case List::kMidEntry: return "u_entry_ram";
    case List::kMidLink: return "u_link_ram";
    case List::kMidFree: return "u_free_ram";
  }
  return "";
}

bool in_input(List list) {
  return list == List::kInputDesc || list == List::kInputLink || list == List::kInputRing0 ||
         list == List::kInputRing1;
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

std::string Backdoor::list_name(List list, int unit) const {
  std::string path = std::string(env_.top_name()) + ".jx_top.";
  if (in_input(list)) {
    path += "g_port[" + std::to_string(unit) + "].u_ibm.";
  } else {
    path += "g_mid[" + std::to_string(unit) + "].u_mid_buf.";
  }
  return path + list_path(list);
}

uint32_t Backdoor::source(Store store, int unit) {
  switch (store) {
    case Store::kInput: return kEccTargetInput + static_cast<uint32_t>(unit);
    case Store::kMiddle: return kEccTargetMid + static_cast<uint32_t>(unit);
    case Store::kOutput: return kEccTargetOutput + static_cast<uint32_t>(unit);
  }
  return 0;
}

Backdoor::Backdoor(Env& env)
    : env_(env), rams_(static_cast<size_t>(3 * kPorts * 4)), regfiles_(static_cast<size_t>(kLists * kPorts)) {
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

  // List register files, checked when a test uses them
  for (int l = 0; l < kLists; ++l) {
    List list = static_cast<List>(l);
    for (int unit = 0; unit < kPorts; ++unit) {
      std::string path = list_name(list, unit);
      const VerilatedScope* scope = env.context()->scopeFind(path.c_str());
      if (!scope) continue;
      VerilatedVar* mem = scope->varFind("mem");
      Regfile& r = regfile(list, unit);
      r.re = scope->varFind("re");
      r.raddr = scope->varFind("raddr");
      r.we = scope->varFind("we");
      r.waddr = scope->varFind("waddr");
      r.wdata = scope->varFind("wdata");
      bool shaped = mem && mem->udims() == 1 && scalar(mem) && mem->entSize() <= 8;
      if (!shaped || !narrow(r.re) || !narrow(r.raddr) || !narrow(r.we) || !narrow(r.waddr) ||
          !scalar(r.wdata)) {
        continue;
      }
      r.mem = mem->datap();
      r.bytes = static_cast<int>(mem->entSize());
      r.depth = mem->unpackedRanges().front().elements();
      r.width = mem->packedRanges().empty() ? 1 : mem->packedRanges().front().elements();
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

// ----------------------------------------------------------------------------
// List register files
// ----------------------------------------------------------------------------
Backdoor::Regfile* Backdoor::usable(List list, int unit) {
  Regfile& r = regfile(list, unit);
  if (r.mem) return &r;
  env_.error("backdoor: " + list_name(list, unit) + " has no public mem, re, raddr, we, waddr and wdata");
  return nullptr;
}

uint64_t Backdoor::entry(const Regfile& r, int addr) const {
  const uint8_t* base = static_cast<const uint8_t*>(r.mem) + static_cast<size_t>(addr) * static_cast<size_t>(r.bytes);
  uint64_t v = 0;
  for (int b = 0; b < r.bytes; ++b) v |= static_cast<uint64_t>(base[b]) << (8 * b);
  return v;
}

void Backdoor::flip_entry(Regfile& r, int addr, const std::vector<int>& bits) {
  uint8_t* base = static_cast<uint8_t*>(r.mem) + static_cast<size_t>(addr) * static_cast<size_t>(r.bytes);
  for (int bit : bits) base[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
}

ListFlip* Backdoor::arm_list(List list, int unit, const std::vector<int>& bits, int addr) {
  Regfile* r = usable(list, unit);
  if (!r) return nullptr;
  for (int bit : bits) {
    if (bit < 0 || bit >= r->width) {
      env_.error("backdoor: bit " + std::to_string(bit) + " outside " + list_name(list, unit));
      return nullptr;
    }
  }
  ListFlip f;
  f.list = list;
  f.unit = unit;
  f.addr = addr;
  f.bits = bits;
  list_flips_.push_back(f);
  return &list_flips_.back();
}

ListFlip* Backdoor::flip_list(List list, int unit, int addr, const std::vector<int>& bits) {
  ListFlip* f = arm_list(list, unit, bits, addr);
  if (!f) return nullptr;
  Regfile& r = regfile(list, unit);
  flip_entry(r, addr, bits);
  f->entry = addr;
  f->write_cycle = env_.cycle();
  f->flipped = true;
  return f;
}

uint64_t Backdoor::list_word(List list, int unit, int addr) const {
  const Regfile& r = regfile(list, unit);
  return r.mem ? entry(r, addr) : 0;
}

int Backdoor::list_width(List list, int unit) const { return regfile(list, unit).width; }

int Backdoor::list_depth(List list, int unit) const { return regfile(list, unit).depth; }

void Backdoor::trace(List list, int unit, bool on) {
  Regfile* r = usable(list, unit);
  if (!r) return;
  r->tracing = on;
  if (on) r->log.clear();
}

const std::vector<ListAccess>& Backdoor::accesses(List list, int unit) const { return regfile(list, unit).log; }

const ListAccess& Backdoor::last_read(List list, int unit, int back) const {
  return regfile(list, unit).last[back ? 1 : 0];
}

uint32_t Probe::read() const { return var_ ? level(var_) : 0; }

Probe Backdoor::probe(Store store, int unit, const std::string& var) {
  std::string path = std::string(env_.top_name()) + ".jx_top.";
  path += store == Store::kInput ? "g_port[" + std::to_string(unit) + "].u_ibm"
                                 : "g_mid[" + std::to_string(unit) + "].u_mid_buf";
  const VerilatedScope* scope = env_.context()->scopeFind(path.c_str());
  const VerilatedVar* v = scope ? scope->varFind(var.c_str()) : nullptr;
  Probe probe;
  if (narrow(v)) {
    probe.var_ = v;
  } else {
    env_.error("backdoor: " + path + "." + var + " is not public");
  }
  return probe;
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

  // List entries flipped after their write, then their reads and writes
  const uint64_t now = env_.cycle() + 1;
  for (ListFlip& f : list_flips_) {
    if (f.rewritten) continue;
    Regfile& r = regfile(f.list, f.unit);
    if (f.entry >= 0 && !f.flipped) {
      flip_entry(r, f.entry, f.bits);
      f.flipped = true;
    }
    if (level(r.re) && f.flipped && static_cast<int>(level(r.raddr)) == f.entry && ++f.reads == 1) {
      f.first_read_cycle = now;
    }
    if (!level(r.we)) continue;
    int waddr = static_cast<int>(level(r.waddr));
    if (f.entry < 0) {
      if (f.addr < 0 || f.addr == waddr) {
        f.entry = waddr;
        f.write_cycle = now;
      }
    } else if (f.flipped && waddr == f.entry) {
      f.rewritten = true;
    }
  }
  for (Regfile& r : regfiles_) {
    if (!r.mem) continue;
    if (level(r.re)) {
      ListAccess a;
      a.cycle = now;
      a.addr = static_cast<int>(level(r.raddr));
      r.last[1] = r.last[0];
      r.last[0] = a;
      if (r.tracing) r.log.push_back(a);
    }
    if (r.tracing && level(r.we)) {
      ListAccess a;
      a.cycle = now;
      a.write = true;
      a.addr = static_cast<int>(level(r.waddr));
      a.data = level64(r.wdata);
      r.log.push_back(a);
    }
  }
  if (cycle_hook) cycle_hook(now);
}

}  // namespace tb
