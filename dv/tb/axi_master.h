#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

#include "types.h"

namespace sbm {

class Harness;

// PORT SIGNALS, ONE PORT
struct AxiPortIn {
  bool awvalid = false;
  AxiAddress aw;
  bool wvalid = false;
  Block wdata{};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  AxiAddress ar;
  bool rready = false;
};

struct AxiPortOut {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint8_t rid = 0;
  Block rdata{};
  uint8_t rresp = 0;
  bool rlast = false;
};

// Probabilities per cycle. A valid, once raised, is held until its handshake.
struct AxiKnobs {
  double aw_valid = 1.0;
  double w_valid = 1.0;
  double ar_valid = 1.0;
  double bready = 1.0;
  double rready = 1.0;
  bool w_before_aw = true;        // W beats may be offered before their AW is accepted
  bool random_idle_payload = true;
  bool strict_b_order = true;     // B in AW order across IDs
  bool wready_check = false;      // WREADY low until the AW of the next W beat's burst is accepted
};

class AxiMaster {
 public:
  AxiMaster(Harness& harness, int port);

  // Queueing, returns the burst serial
  uint64_t write(AxiWriteBurst burst);
  uint64_t read(AxiReadBurst burst);
  uint64_t write_block(uint8_t id, uint32_t addr, const Block& data, uint32_t strobe = 0xffffffffu);
  uint64_t write_incr(uint8_t id, uint32_t addr, const std::vector<Block>& data,
                      uint32_t strobe = 0xffffffffu);
  uint64_t read_incr(uint8_t id, uint32_t addr, unsigned beats);

  AxiKnobs& knobs() { return knobs_; }
  int port() const { return port_; }

  bool idle() const;
  size_t writes_waiting() const { return aw_queue_.size(); }
  size_t reads_waiting() const { return ar_queue_.size(); }
  size_t writes_outstanding() const { return b_pending_.size(); }
  size_t reads_outstanding() const { return r_pending_.size(); }

  uint64_t aw_count() const { return aw_count_; }
  uint64_t w_count() const { return w_count_; }
  uint64_t b_count() const { return b_count_; }
  uint64_t ar_count() const { return ar_count_; }
  uint64_t r_count() const { return r_count_; }

  // Harness side
  void drive(AxiPortIn& in);
  void sample(const AxiPortIn& in, const AxiPortOut& out);
  void flush();

 private:
  struct WriteEntry {
    AxiWriteBurst burst;
    bool aw_done = false;
    unsigned w_done = 0;
  };
  struct ReadEntry {
    AxiReadBurst burst;
    unsigned r_done = 0;
  };

  void check_b(const AxiPortOut& out);
  void check_r(const AxiPortOut& out, bool fire);

  Harness& harness_;
  int port_;
  AxiKnobs knobs_;

  std::deque<std::shared_ptr<WriteEntry>> aw_queue_;  // AW not yet accepted
  std::deque<std::shared_ptr<WriteEntry>> w_queue_;   // W beats not all accepted
  std::deque<std::shared_ptr<WriteEntry>> b_pending_; // AW accepted, no B yet
  std::deque<std::shared_ptr<ReadEntry>> ar_queue_;
  std::deque<std::shared_ptr<ReadEntry>> r_pending_;  // AR accepted, R not complete
  std::shared_ptr<ReadEntry> r_current_;              // burst in progress on R

  bool aw_valid_ = false;
  bool w_valid_ = false;
  bool ar_valid_ = false;
  AxiPortOut previous_out_;
  bool previous_bready_ = false;
  bool previous_rready_ = false;
  bool wready_early_ = false;

  uint64_t aw_count_ = 0;
  uint64_t w_count_ = 0;
  uint64_t b_count_ = 0;
  uint64_t ar_count_ = 0;
  uint64_t r_count_ = 0;
};

}  // namespace sbm
