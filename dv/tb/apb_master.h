#pragma once

#include <cstdint>

namespace sbm {

struct ApbIn {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
};

struct ApbOut {
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
};

class ApbMaster {
 public:
  void start(bool write, uint32_t addr, uint32_t data);
  bool busy() const { return state_ != State::kIdle; }
  bool done() const { return done_; }
  uint32_t read_data() const { return read_data_; }
  bool slverr() const { return slverr_; }
  unsigned wait_states() const { return wait_states_; }

  void drive(ApbIn& in) const;
  void sample(const ApbOut& out);
  void flush();

 private:
  enum class State { kIdle, kSetup, kAccess };
  State state_ = State::kIdle;
  bool write_ = false;
  uint32_t addr_ = 0;
  uint32_t data_ = 0;
  bool done_ = false;
  uint32_t read_data_ = 0;
  bool slverr_ = false;
  unsigned wait_states_ = 0;
};

}  // namespace sbm
