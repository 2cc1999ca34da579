// ============================================================================
// jx_tb_backdoor.h : bit flips in stored cell words and list entries
// ============================================================================

#ifndef JX_TB_BACKDOOR_H
#define JX_TB_BACKDOOR_H

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "jx_tb_env.h"

class VerilatedVar;

namespace tb {

constexpr int kWordBits  = 576;
constexpr int kWordWords = kWordBits / 32;
constexpr int kStoreCells = 128;

enum class Store { kInput, kMiddle, kOutput };

// One armed flip. The bits are flipped in the entry that the next write of
// the bank stores, in the cycle after that write, so the flip lands in the
// word of one cell as ECC_INJECT does for word 0.
struct WordFlip {
  Store store = Store::kInput;
  int unit = 0;
  int bank = 0;
  std::vector<int> bits;

  // Outcome
  int entry = -1;
  uint64_t write_cycle = 0;
  bool flipped = false;
  int reads = 0;                // reads of the entry before it is written again
  uint64_t first_read_cycle = 0;
  bool rewritten = false;
};

// List register files (jx_tp_ram) of the input and middle buffers
enum class List { kInputDesc, kInputLink, kInputRing0, kInputRing1, kMidEntry, kMidLink, kMidFree };
constexpr int kLists = 7;

// One read or write of a list register file
struct ListAccess {
  uint64_t cycle = 0;
  bool write = false;
  int addr = 0;
  uint64_t data = 0;  // written word
};

// One armed flip of a list entry. With now set the stored entry at addr is
// flipped at once, otherwise the entry of the next write (at addr, if addr
// is not -1) is flipped in the cycle after that write.
struct ListFlip {
  List list = List::kInputDesc;
  int unit = 0;
  int addr = -1;
  std::vector<int> bits;

  // Outcome
  int entry = -1;
  uint64_t write_cycle = 0;
  bool flipped = false;
  int reads = 0;  // reads of the entry before it is written again
  uint64_t first_read_cycle = 0;
  bool rewritten = false;
};

// Level of one unit port, read between edges
class Probe {
 public:
  bool valid() const { return var_ != nullptr; }
  uint32_t read() const;

 private:
  friend class Backdoor;
  const VerilatedVar* var_ = nullptr;
};

// The behavioral RAMs of jx_sp_ram are reached through their public mem
// array and their port levels (dv/tb/jx_tb_backdoor.vlt). A build without
// them, such as the netlist, has no backdoor and a test that needs it fails.
class Backdoor {
 public:
  explicit Backdoor(Env& env);
  ~Backdoor();

  bool available() const { return missing_.empty(); }
  const std::string& missing() const { return missing_; }

  WordFlip* arm(Store store, int unit, int bank, const std::vector<int>& bits);
  bool idle() const;

  std::string name(Store store, int unit, int bank) const;
  static uint32_t source(Store store, int unit);

  // List register files
  ListFlip* arm_list(List list, int unit, const std::vector<int>& bits, int addr = -1);
  ListFlip* flip_list(List list, int unit, int addr, const std::vector<int>& bits);
  uint64_t list_word(List list, int unit, int addr) const;
  int list_width(List list, int unit) const;
  int list_depth(List list, int unit) const;
  std::string list_name(List list, int unit) const;
  void trace(List list, int unit, bool on);
  const std::vector<ListAccess>& accesses(List list, int unit) const;
  // Last two reads of a list, the latest first (cycle 0 if none)
  const ListAccess& last_read(List list, int unit, int back = 0) const;

  // One port of an input or middle buffer that dv/tb/jx_tb_backdoor.vlt
  // makes public
  Probe probe(Store store, int unit, const std::string& var);

  // Called before every edge with the number of the cycle that the edge ends
  std::function<void(uint64_t)> cycle_hook;

 private:
  struct Ram {
    uint32_t* mem = nullptr;
    const VerilatedVar* ce = nullptr;
    const VerilatedVar* we = nullptr;
    const VerilatedVar* addr = nullptr;
  };

  struct Regfile {
    void* mem = nullptr;
    int bytes = 0;  // bytes per entry
    int depth = 0;
    int width = 0;
    const VerilatedVar* re = nullptr;
    const VerilatedVar* raddr = nullptr;
    const VerilatedVar* we = nullptr;
    const VerilatedVar* waddr = nullptr;
    const VerilatedVar* wdata = nullptr;
    bool tracing = false;
    std::vector<ListAccess> log;
    ListAccess last[2];
  };

  void before_edge();
  Ram& ram(Store store, int unit, int bank) {
    return rams_[static_cast<size_t>((static_cast<int>(store) * kPorts + unit) * 4 + bank)];
  }
  Regfile& regfile(List list, int unit) {
    return regfiles_[static_cast<size_t>(static_cast<int>(list) * kPorts + unit)];
  }
  const Regfile& regfile(List list, int unit) const {
    return regfiles_[static_cast<size_t>(static_cast<int>(list) * kPorts + unit)];
  }
  Regfile* usable(List list, int unit);
  uint64_t entry(const Regfile& r, int addr) const;
  void flip_entry(Regfile& r, int addr, const std::vector<int>& bits);

  Env& env_;
  std::vector<Ram> rams_;
  std::vector<Regfile> regfiles_;
  std::string missing_;
  std::deque<WordFlip> flips_;
  std::deque<ListFlip> list_flips_;
};

}  // namespace tb

#endif
