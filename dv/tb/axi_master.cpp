#include "axi_master.h"

#include "harness.h"

namespace sbm {

namespace {
uint64_t next_serial = 1;

void random_block(Harness& harness, Block& block) {
  for (int word = 0; word < kBlockBytes / 8; word++) {
    uint64_t value = harness.rng()();
    for (int byte = 0; byte < 8; byte++) block[word * 8 + byte] = uint8_t(value >> (8 * byte));
  }
}

void random_address(Harness& harness, AxiAddress& address) {
  uint64_t value = harness.rng()();
  address.id = uint8_t(value & 63);
  address.addr = uint32_t(value >> 8);
  address.len = uint8_t(value >> 40);
  address.size = uint8_t(value >> 48) & 7;
  address.burst = uint8_t(value >> 51) & 3;
  address.lock = (value >> 53) & 1;
  address.qos = uint8_t(value >> 56) & 15;
}
}  // namespace

AxiMaster::AxiMaster(Harness& harness, int port) : harness_(harness), port_(port) {}

uint64_t AxiMaster::write(AxiWriteBurst burst) {
  burst.serial = next_serial++;
  unsigned beats = unsigned(burst.address.len) + 1;
  burst.data.resize(beats);
  burst.strobe.resize(beats, 0xffffffffu);
  auto entry = std::make_shared<WriteEntry>();
  entry->burst = std::move(burst);
  aw_queue_.push_back(entry);
  w_queue_.push_back(entry);
  return entry->burst.serial;
}

uint64_t AxiMaster::read(AxiReadBurst burst) {
  burst.serial = next_serial++;
  auto entry = std::make_shared<ReadEntry>();
  entry->burst = burst;
  ar_queue_.push_back(entry);
  return entry->burst.serial;
}

uint64_t AxiMaster::write_block(uint8_t id, uint32_t addr, const Block& data, uint32_t strobe) {
  return write_incr(id, addr, {data}, strobe);
}

uint64_t AxiMaster::write_incr(uint8_t id, uint32_t addr, const std::vector<Block>& data, uint32_t strobe) {
  AxiWriteBurst burst;
  burst.address.id = id;
  burst.address.addr = addr;
  burst.address.len = uint8_t(data.size() - 1);
  burst.address.size = 5;
  burst.address.burst = kBurstIncr;
  burst.data = data;
  burst.strobe.assign(data.size(), strobe);
  return write(std::move(burst));
}

uint64_t AxiMaster::read_incr(uint8_t id, uint32_t addr, unsigned beats) {
  AxiReadBurst burst;
  burst.address.id = id;
  burst.address.addr = addr;
  burst.address.len = uint8_t(beats - 1);
  burst.address.size = 5;
  burst.address.burst = kBurstIncr;
  return read(burst);
}

bool AxiMaster::idle() const {
  return aw_queue_.empty() && w_queue_.empty() && b_pending_.empty() && ar_queue_.empty() &&
         r_pending_.empty();
}

void AxiMaster::flush() {
  aw_queue_.clear();
  w_queue_.clear();
  b_pending_.clear();
  ar_queue_.clear();
  r_pending_.clear();
  r_current_.reset();
  aw_valid_ = false;
  w_valid_ = false;
  ar_valid_ = false;
  previous_out_ = AxiPortOut();
  previous_bready_ = false;
  previous_rready_ = false;
  wready_early_ = false;
}

// DRIVE

void AxiMaster::drive(AxiPortIn& in) {
  if (!aw_valid_ && !aw_queue_.empty() && harness_.chance(knobs_.aw_valid)) aw_valid_ = true;
  if (!ar_valid_ && !ar_queue_.empty() && harness_.chance(knobs_.ar_valid)) ar_valid_ = true;
  if (!w_valid_ && !w_queue_.empty()) {
    const auto& head = w_queue_.front();
    bool allowed = knobs_.w_before_aw || head->aw_done;
    if (allowed && harness_.chance(knobs_.w_valid)) w_valid_ = true;
  }

  in.awvalid = aw_valid_;
  if (aw_valid_) {
    in.aw = aw_queue_.front()->burst.address;
  } else if (knobs_.random_idle_payload) {
    random_address(harness_, in.aw);
  }

  in.arvalid = ar_valid_;
  if (ar_valid_) {
    in.ar = ar_queue_.front()->burst.address;
  } else if (knobs_.random_idle_payload) {
    random_address(harness_, in.ar);
  }

  in.wvalid = w_valid_;
  if (w_valid_) {
    const auto& head = w_queue_.front();
    unsigned beat = head->w_done;
    in.wdata = head->burst.data[beat];
    in.wstrb = head->burst.strobe[beat];
    in.wlast = head->burst.last_override ? bool(head->burst.last_pattern.at(beat))
                                         : beat == head->burst.address.len;
  } else if (knobs_.random_idle_payload) {
    random_block(harness_, in.wdata);
    in.wstrb = uint32_t(harness_.rng()());
    in.wlast = harness_.rng()() & 1;
  }

  in.bready = harness_.chance(knobs_.bready);
  in.rready = harness_.chance(knobs_.rready);
}

// SAMPLE
// Responses are checked before this cycle's requests are taken, because a response can only
// belong to a request accepted in an earlier cycle.

void AxiMaster::check_b(const AxiPortOut& out) {
  if (previous_out_.bvalid && !previous_bready_) {
    if (!out.bvalid) {
      harness_.error("port %d: BVALID dropped before BREADY", port_);
    } else if (out.bid != previous_out_.bid || out.bresp != previous_out_.bresp) {
      harness_.error("port %d: B payload changed while waiting (BID %u->%u BRESP %u->%u)", port_,
                     previous_out_.bid, out.bid, previous_out_.bresp, out.bresp);
    }
  }
  if (!out.bvalid) return;

  std::shared_ptr<WriteEntry> match;
  size_t index = 0;
  for (; index < b_pending_.size(); index++) {
    if (b_pending_[index]->burst.address.id == out.bid) {
      match = b_pending_[index];
      break;
    }
  }
  bool fresh = !(previous_out_.bvalid && !previous_bready_);
  if (fresh) {
    if (!match) {
      harness_.error("port %d: B with ID %u matches no outstanding write", port_, out.bid);
    } else {
      if (knobs_.strict_b_order && index != 0) {
        harness_.error("port %d: B for ID %u (burst %llu) ahead of older burst %llu with ID %u", port_,
                       out.bid, (unsigned long long)match->burst.serial,
                       (unsigned long long)b_pending_.front()->burst.serial,
                       b_pending_.front()->burst.address.id);
      }
      if (match->w_done <= match->burst.address.len) {
        harness_.error("port %d: B for burst %llu ID %u before its last W beat (%u of %u accepted)",
                       port_, (unsigned long long)match->burst.serial, out.bid, match->w_done,
                       match->burst.address.len + 1u);
      }
    }
  }
}

void AxiMaster::check_r(const AxiPortOut& out, bool fire) {
  if (previous_out_.rvalid && !previous_rready_) {
    if (!out.rvalid) {
      harness_.error("port %d: RVALID dropped before RREADY", port_);
    } else if (out.rid != previous_out_.rid || out.rresp != previous_out_.rresp ||
               out.rlast != previous_out_.rlast || out.rdata != previous_out_.rdata) {
      harness_.error("port %d: R payload changed while waiting (RID %u->%u)", port_, previous_out_.rid,
                     out.rid);
    }
  }
  if (!fire) return;

  r_count_++;
  uint64_t cycle = harness_.cycle();
  if (!r_current_) {
    for (auto& entry : r_pending_) {
      if (entry->burst.address.id == out.rid) {
        r_current_ = entry;
        break;
      }
    }
    if (!r_current_) {
      harness_.error("port %d: R beat with ID %u matches no outstanding read", port_, out.rid);
      for (Listener* listener : harness_.listeners()) {
        listener->on_r(cycle, port_, out.rid, out.rdata, out.rresp, out.rlast, nullptr, 0);
      }
      return;
    }
  } else if (out.rid != r_current_->burst.address.id) {
    harness_.error("port %d: R beat with ID %u interleaved into burst %llu of ID %u at beat %u", port_,
                   out.rid, (unsigned long long)r_current_->burst.serial, r_current_->burst.address.id,
                   r_current_->r_done);
  }

  auto entry = r_current_;
  unsigned beat = entry->r_done;
  bool expected_last = beat == entry->burst.address.len;
  if (out.rlast != expected_last) {
    harness_.error("port %d: RLAST %d on beat %u of burst %llu (ID %u, %u beats)", port_, out.rlast, beat,
                   (unsigned long long)entry->burst.serial, entry->burst.address.id,
                   entry->burst.address.len + 1u);
  }
  for (Listener* listener : harness_.listeners()) {
    listener->on_r(cycle, port_, out.rid, out.rdata, out.rresp, out.rlast, &entry->burst, int(beat));
  }
  entry->r_done++;
  if (expected_last) {
    for (auto it = r_pending_.begin(); it != r_pending_.end(); ++it) {
      if (*it == entry) {
        r_pending_.erase(it);
        break;
      }
    }
    r_current_.reset();
  }
}

void AxiMaster::sample(const AxiPortIn& in, const AxiPortOut& out) {
  uint64_t cycle = harness_.cycle();

  check_b(out);
  if (out.bvalid && in.bready) {
    b_count_++;
    std::shared_ptr<WriteEntry> match;
    for (auto it = b_pending_.begin(); it != b_pending_.end(); ++it) {
      if ((*it)->burst.address.id == out.bid) {
        match = *it;
        b_pending_.erase(it);
        break;
      }
    }
    for (Listener* listener : harness_.listeners()) {
      listener->on_b(cycle, port_, out.bid, out.bresp, match ? &match->burst : nullptr);
    }
  }

  check_r(out, out.rvalid && in.rready);

  if (in.awvalid && out.awready) {
    auto entry = aw_queue_.front();
    aw_queue_.pop_front();
    entry->aw_done = true;
    b_pending_.push_back(entry);
    aw_valid_ = false;
    aw_count_++;
    for (Listener* listener : harness_.listeners()) listener->on_aw(cycle, port_, entry->burst);
  }

  // The AW of this cycle counts as accepted, so WREADY may rise with it. A stretch of early WREADY
  // is reported once.
  if (knobs_.wready_check) {
    bool early = out.wready && (w_queue_.empty() || !w_queue_.front()->aw_done);
    if (early && !wready_early_) {
      if (w_queue_.empty()) {
        harness_.error("port %d: WREADY high with no write burst waiting for W (%llu AW and %llu W beats accepted)", port_,
                       (unsigned long long)aw_count_, (unsigned long long)w_count_);
      } else {
        const auto& head = w_queue_.front();
        harness_.error("port %d: WREADY high before the AW of burst %llu, which W beat %u belongs to (AxLEN %u, %llu AW "
                       "and %llu W beats accepted)",
                       port_, (unsigned long long)head->burst.serial, head->w_done, head->burst.address.len,
                       (unsigned long long)aw_count_, (unsigned long long)w_count_);
      }
    }
    wready_early_ = early;
  }

  if (in.wvalid && out.wready) {
    auto entry = w_queue_.front();
    if (!entry->aw_done) {
      harness_.error("port %d: W beat %u of burst %llu accepted before its AW", port_, entry->w_done,
                     (unsigned long long)entry->burst.serial);
    }
    unsigned beat = entry->w_done++;
    w_valid_ = false;
    w_count_++;
    for (Listener* listener : harness_.listeners()) listener->on_w(cycle, port_, entry->burst, int(beat));
    if (entry->w_done > entry->burst.address.len) w_queue_.pop_front();
  }

  if (in.arvalid && out.arready) {
    auto entry = ar_queue_.front();
    ar_queue_.pop_front();
    r_pending_.push_back(entry);
    ar_valid_ = false;
    ar_count_++;
    for (Listener* listener : harness_.listeners()) listener->on_ar(cycle, port_, entry->burst);
  }

  previous_out_ = out;
  previous_bready_ = in.bready;
  previous_rready_ = in.rready;
}

}  // namespace sbm
