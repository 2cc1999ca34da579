// ============================================================================
// jx_tb_backdoor.h : bit flips in stored cell words
// ============================================================================

#ifndef JX_TB_BACKDOOR_H
#define JX_TB_BACKDOOR_H

#include <cstdint>
#include <deque>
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

 private:
  struct Ram {
    uint32_t* mem = nullptr;
    const VerilatedVar* ce = nullptr;
    const VerilatedVar* we = nullptr;
    const VerilatedVar* addr = nullptr;
  };

  void before_edge();
  Ram& ram(Store store, int unit, int bank) {
    return rams_[static_cast<size_t>((static_cast<int>(store) * kPorts + unit) * 4 + bank)];
  }

  Env& env_;
  std::vector<Ram> rams_;
  std::string missing_;
  std::deque<WordFlip> flips_;
};

}  // namespace tb

#endif
