// ============================================================================
// jx_reseq_model.h : output resequencer reference model
// ============================================================================

#ifndef JX_RESEQ_MODEL_H
#define JX_RESEQ_MODEL_H

#include <vector>

namespace jx {

// A released entry. Tokens step the expected number and send nothing to egress.
struct ReseqOut {
  int input, cls, seq;
  bool token;
};

// Classification of one arrival
enum class ReseqArrival { kInOrder, kAhead, kLate, kAnon };

class ReseqModel {
 public:
  explicit ReseqModel(int ports);
  void reset();

  // One arriving copy. kill marks a kill token, anon an anonymous token
  // (input and seq are then ignored). Returns what is released as a
  // consequence, in order, including chains of held tags.
  std::vector<ReseqOut> arrive(int input, int cls, int seq, bool kill, bool anon);

  // Loss timer of (input, class) expired: the expected number steps by one,
  // the lost-copy count of the class drops and held tags chain out.
  std::vector<ReseqOut> loss_timeout(int input, int cls);

  // Whether the loss timer of the pair may run on what the model can see:
  // a lost copy is recorded for the class and the pair holds tags. A head
  // ahead of expected in a middle buffer also makes the pair wait, which
  // only the caller can see.
  bool loss_possible(int input, int cls) const;

  int expected(int input, int cls) const;
  int held() const;
  int held(int input, int cls) const;
  int late_count() const { return late_count_; }
  int kill_count() const { return kill_count_; }
  int lost_count(int cls) const { return lost_count_[cls]; }
  int loss_count() const { return loss_count_; }
  int anon_count() const { return anon_count_; }
  int errors() const { return errors_; }
  ReseqArrival last_arrival() const { return last_arrival_; }

 private:
  struct Tag {
    int seq;
    bool token;
  };

  int pair(int input, int cls) const { return input * 2 + cls; }
  void step_and_chain(int input, int cls, std::vector<ReseqOut>& out);

  int ports_;
  std::vector<int> expected_;            // (input, class)
  std::vector<std::vector<Tag>> held_;   // (input, class)
  int lost_count_[2] = {0, 0};
  int late_count_ = 0;
  int kill_count_ = 0;
  int loss_count_ = 0;
  int anon_count_ = 0;
  int errors_ = 0;
  ReseqArrival last_arrival_ = ReseqArrival::kInOrder;
};

}  // namespace jx

#endif
