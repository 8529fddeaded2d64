#include "apb_master.h"

namespace sbm {

void ApbMaster::start(bool write, uint32_t addr, uint32_t data) {
  state_ = State::kSetup;
  write_ = write;
  addr_ = addr;
  data_ = data;
  done_ = false;
  slverr_ = false;
  wait_states_ = 0;
}

void ApbMaster::drive(ApbIn& in) const {
  in.psel = state_ != State::kIdle;
  in.penable = state_ == State::kAccess;
  in.pwrite = write_;
  in.paddr = addr_;
  in.pwdata = data_;
  in.pstrb = 0xf;
}

void ApbMaster::sample(const ApbOut& out) {
  switch (state_) {
    case State::kIdle:
      return;
    case State::kSetup:
      state_ = State::kAccess;
      return;
    case State::kAccess:
      if (!out.pready) {
        wait_states_++;
        return;
      }
      read_data_ = out.prdata;
      slverr_ = out.pslverr;
      done_ = true;
      state_ = State::kIdle;
      return;
  }
}

void ApbMaster::flush() {
  state_ = State::kIdle;
  done_ = false;
}

}  // namespace sbm
