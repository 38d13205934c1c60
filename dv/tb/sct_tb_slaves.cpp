#include <algorithm>
#include <cstdio>
#include <cstring>

#include "sct_tb.h"
#include "sct_tb_pins.h"

namespace sct {

// REPORT
void Report::fail(uint64_t cycle, const std::string& what) {
  failures_++;
  std::string line = "cycle " + std::to_string(cycle) + ": " + what;
  if (first_.empty()) first_ = line;
  if (failures_ <= 25) std::printf("ERROR: %s\n", line.c_str());
}

// HISTORY
void History::watch(const std::vector<AddrRange>& ranges, const Memory& memory) {
  ranges_ = ranges;
  values_.clear();
  for (const AddrRange& range : ranges)
    for (uint32_t word = range.lo & ~3u; word < range.hi; word += 4) values_[word].push_back(memory.read32(word));
}

bool History::watched(uint32_t addr) const {
  for (const AddrRange& range : ranges_)
    if (range.overlaps(addr, 1)) return true;
  return false;
}

void History::record(uint32_t addr, uint32_t bytes, const Memory& memory) {
  for (uint32_t word = addr & ~3u; word < addr + bytes; word += 4) {
    if (watched(word)) values_[word].push_back(memory.read32(word));
  }
}

const std::vector<uint32_t>& History::values(uint32_t word) const {
  static const std::vector<uint32_t> none;
  auto it = values_.find(word & ~3u);
  return it == values_.end() ? none : it->second;
}

bool History::held(uint32_t word, uint32_t value) const {
  auto it = values_.find(word & ~3u);
  if (it == values_.end()) return false;
  for (uint32_t old : it->second)
    if (old == value) return true;
  return false;
}

// CYCLE STATISTICS
void CycleStats::add(uint64_t value) {
  count++;
  sum += value;
  min = std::min(min, value);
  max = std::max(max, value);
}

// AXI SLAVE
AxiSlave::AxiSlave(Memory& memory, const Options& options, const KernelImage& image, Report& report,
                   History& history, std::mt19937_64& rng)
    : memory_(memory), options_(options), report_(report), history_(history), rng_(rng) {
  read_errors_ = image.read_errors;
  write_errors_ = image.write_errors;
  for (const CfgRecord& r : image.pokes)
    pokes_.push_back(Poke{r.arg[0] & ~127u, r.arg[1], r.arg[2], r.arg[3], r.arg[4] != 0, true, 0});
  for (const CfgRecord& r : image.slow_reads) slow_reads_.push_back(SlowRead{r.arg[0], r.arg[1], r.arg[2], r.arg[3]});
}

void AxiSlave::reset() {
  reads_.clear();
  current_ = -1;
  addresses_.clear();
  write_data_.clear();
  writes_.clear();
  responses_.clear();
  ar_pending_ = aw_pending_ = w_pending_ = false;
  r_valid_ = b_valid_ = false;
  for (Poke& poke : pokes_) poke.armed = true;
  read_beats = write_beats = 0;
  first_read_beat = last_read_beat = 0;
  beat_cycles_.clear();
  last_ar_.fill(0);
  last_rlast_.fill(0);
  round_by_id_.fill(CycleStats{});
  gap_by_id_.fill(CycleStats{});
  round_ = gap_ = ar_to_rlast_ = CycleStats{};
  gap_histogram_.clear();
}

uint64_t AxiSlave::middle_read_beats(uint64_t& beats) const {
  beats = 0;
  if (beat_cycles_.empty()) return 0;
  uint64_t span = last_read_beat - first_read_beat + 1;
  uint64_t low = first_read_beat + span / 10;
  uint64_t high = last_read_beat - span / 10;
  for (uint64_t cycle : beat_cycles_) beats += cycle >= low && cycle <= high;
  return high - low + 1;
}

// Rounds and gaps are taken on one ARID: AR to the next AR, and last beat to the next AR. The
// totals cover the data-cache IDs (the MSHRs) alone.
void AxiSlave::print_read_stats() const {
  auto line = [](const char* what, const CycleStats& stats) {
    std::printf("axi: %s: %llu, mean %.1f, min %llu, max %llu cycles\n", what,
                static_cast<unsigned long long>(stats.count), stats.mean(),
                static_cast<unsigned long long>(stats.count ? stats.min : 0),
                static_cast<unsigned long long>(stats.max));
  };
  uint64_t span = beat_cycles_.empty() ? 0 : last_read_beat - first_read_beat + 1;
  std::printf("axi: R beats %llu in %llu cycles from the first to the last, R channel busy %.1f%% of them\n",
              static_cast<unsigned long long>(read_beats), static_cast<unsigned long long>(span),
              span == 0 ? 0.0 : 100.0 * static_cast<double>(read_beats) / static_cast<double>(span));
  if (span >= 10) {
    std::array<uint64_t, 10> beats{};
    for (uint64_t cycle : beat_cycles_) beats[std::min<uint64_t>(9, (cycle - first_read_beat) * 10 / span)]++;
    std::string tenths;
    for (int k = 0; k < 10; k++) {
      uint64_t start = span * static_cast<uint64_t>(k) / 10;
      uint64_t end = span * static_cast<uint64_t>(k + 1) / 10;
      char text[16];
      std::snprintf(text, sizeof(text), " %.1f", 100.0 * static_cast<double>(beats[static_cast<size_t>(k)]) /
                                                     static_cast<double>(end - start));
      tenths += text;
    }
    std::printf("axi: R channel busy by tenth of the window, %%:%s\n", tenths.c_str());
  }
  line("MSHR rounds (AR to next AR on one ARID 0 to 31)", round_);
  line("reads, AR to last beat (ARID 0 to 31)", ar_to_rlast_);
  line("last beat to next AR on one ARID 0 to 31", gap_);
  std::string histogram;
  uint64_t above = 0;
  for (const auto& [gap, count] : gap_histogram_) {
    if (gap > 16) {
      above += count;
      continue;
    }
    histogram += " " + std::to_string(gap) + ":" + std::to_string(count);
  }
  std::printf("axi: last beat to next AR, cycles:count%s >16:%llu\n", histogram.c_str(),
              static_cast<unsigned long long>(above));
  for (uint32_t id = 0; id < kReadIds; id++) {
    const CycleStats& round = round_by_id_[id];
    const CycleStats& gap = gap_by_id_[id];
    if (round.count == 0 && gap.count == 0) continue;
    std::printf("axi: ARID %2u: %llu rounds mean %.1f min %llu max %llu, last beat to AR mean %.1f min %llu max %llu\n",
                id, static_cast<unsigned long long>(round.count), round.mean(),
                static_cast<unsigned long long>(round.count ? round.min : 0), static_cast<unsigned long long>(round.max),
                gap.mean(), static_cast<unsigned long long>(gap.count ? gap.min : 0),
                static_cast<unsigned long long>(gap.max));
  }
}

uint64_t AxiSlave::latency(int base, uint64_t& serial) {
  uint64_t extra = options_.jitter > 0 ? rng_() % static_cast<uint64_t>(options_.jitter + 1) : 0;
  if (options_.latency_sweep > 0) extra += serial++ % static_cast<uint64_t>(options_.latency_sweep);
  return static_cast<uint64_t>(base) + extra;
}

void AxiSlave::atomic_request(uint32_t addr, uint64_t cycle) {
  for (Poke& poke : pokes_) {
    if (poke.on_atomic && poke.armed && poke.line == (addr & ~127u)) {
      poke.armed = false;
      poke.due = cycle + poke.delay;
    }
  }
}

void AxiSlave::drive(AxiPins& pins, uint64_t cycle) {
  std::uniform_real_distribution<double> coin(0.0, 1.0);

  // Memory changed behind the core.
  for (Poke& poke : pokes_) {
    if (!poke.armed && poke.due != 0 && poke.due == cycle) {
      if (options_.trace) std::printf("%8llu poke  %08x = %08x\n", static_cast<unsigned long long>(cycle), poke.addr, poke.value);
      memory_.write32(poke.addr, poke.value);
      history_.record(poke.addr, 4, memory_);
      if (on_poke) on_poke(poke.addr, poke.value);
      poke.due = 0;
    }
  }

  ar_ready_ = coin(rng_) < options_.ar_ready;
  aw_ready_ = coin(rng_) < options_.aw_ready;
  w_ready_ = coin(rng_) < options_.w_ready;

  // READ DATA
  if (current_ < 0 || options_.interleave) {
    std::vector<int> eligible;
    std::vector<uint32_t> ids_seen;
    for (size_t i = 0; i < reads_.size(); i++) {
      bool first_of_id = true;
      for (uint32_t id : ids_seen) first_of_id = first_of_id && id != reads_[i].id;
      ids_seen.push_back(reads_[i].id);
      if (!first_of_id || reads_[i].ready > cycle) continue;
      eligible.push_back(static_cast<int>(i));
    }
    if (!eligible.empty()) {
      if (options_.interleave) current_ = eligible[rng_() % eligible.size()];
      else if (current_ < 0) current_ = eligible.front();
    } else if (options_.interleave && current_ >= 0 && reads_[current_].beat == 0) {
      current_ = -1;
    }
  }
  r_valid_ = current_ >= 0;
  pins.r_valid = r_valid_;
  if (r_valid_) {
    const Read& read = reads_[static_cast<size_t>(current_)];
    pins.r_id = read.id;
    std::memcpy(pins.r_data, read.data.data() + 32 * read.beat, 32);
    pins.r_resp = read.resp[static_cast<size_t>(read.beat)];
    pins.r_last = read.beat == 3;
  } else {
    pins.r_id = 0;
    pins.r_resp = 0;
    pins.r_last = false;
  }

  // WRITE RESPONSE
  b_valid_ = !responses_.empty() && responses_.front().ready <= cycle;
  pins.b_valid = b_valid_;
  pins.b_id = 0;
  pins.b_resp = b_valid_ ? responses_.front().resp : 0;
  pins.ar_ready = ar_ready_;
  pins.aw_ready = aw_ready_;
  pins.w_ready = w_ready_;
}

void AxiSlave::sample(const AxiPins& pins, uint64_t cycle, bool in_reset) {
  if (in_reset) return;
  char text[200];

  // READ ADDRESS
  if (ar_pending_ && (!pins.ar_valid || pins.ar_addr != ar_last_addr_ || pins.ar_id != ar_last_id_))
    report_.fail(cycle, "AR valid withdrawn or changed before ready");
  ar_pending_ = false;
  if (pins.ar_valid && ar_ready_) {
    events++;
    if (pins.ar_len != 3 || pins.ar_size != 5 || pins.ar_burst != 1 || (pins.ar_addr & 127) != 0 || pins.ar_id > 35) {
      std::snprintf(text, sizeof(text), "AR id %u addr %08x len %u size %u burst %u is not a line read",
                    pins.ar_id, pins.ar_addr, pins.ar_len, pins.ar_size, pins.ar_burst);
      report_.fail(cycle, text);
    }
    if (options_.one_read_per_line && pins.ar_id < 32) {
      for (const Read& other : reads_) {
        if (other.id < 32 && other.addr == (pins.ar_addr & ~127u)) {
          std::snprintf(text, sizeof(text), "AR id %u reads line %08x, which id %u is still reading", pins.ar_id,
                        pins.ar_addr & ~127u, other.id);
          report_.fail(cycle, text);
        }
      }
    }
    if (options_.trace)
      std::printf("%8llu ar    id %u addr %08x\n", static_cast<unsigned long long>(cycle), pins.ar_id, pins.ar_addr);
    Read read;
    read.id = pins.ar_id;
    read.addr = pins.ar_addr & ~127u;
    for (uint32_t i = 0; i < 128; i++) read.data[i] = memory_.read8(read.addr + i);
    for (int beat = 0; beat < 4; beat++) {
      read.resp[static_cast<size_t>(beat)] = 0;
      for (const AddrRange& range : read_errors_)
        if (range.overlaps(read.addr + 32u * static_cast<uint32_t>(beat), 32)) read.resp[static_cast<size_t>(beat)] = static_cast<uint8_t>(range.resp);
    }
    if (pins.ar_id < kReadIds) {
      uint32_t id = pins.ar_id;
      bool mshr = id < 32;
      if (last_ar_[id] != 0) {
        round_by_id_[id].add(cycle - last_ar_[id]);
        if (mshr) round_.add(cycle - last_ar_[id]);
      }
      if (last_rlast_[id] != 0) {
        uint64_t gap = cycle - last_rlast_[id];
        gap_by_id_[id].add(gap);
        if (mshr) {
          gap_.add(gap);
          gap_histogram_[gap]++;
        }
      }
      last_ar_[id] = cycle;
    }
    read.accepted = cycle;
    read.ready = cycle + latency(options_.read_latency, read_serial_);
    // The random draw is made only for a slow line, so the timing of kernels without one is unchanged.
    for (const SlowRead& slow : slow_reads_) {
      if (read.addr < slow.hi && read.addr + 128 > slow.lo) {
        read.ready = cycle + slow.min + rng_() % (static_cast<uint64_t>(slow.max - slow.min) + 1);
        if (options_.trace)
          std::printf("%8llu slow  id %u addr %08x answered at %llu\n", static_cast<unsigned long long>(cycle),
                      read.id, read.addr, static_cast<unsigned long long>(read.ready));
        break;
      }
    }
    read.beat = 0;
    reads_.push_back(read);
    for (Poke& poke : pokes_) {
      if (!poke.on_atomic && poke.armed && poke.line == read.addr) {
        poke.armed = false;
        poke.due = cycle + poke.delay;
      }
    }
  } else if (pins.ar_valid) {
    ar_pending_ = true;
    ar_last_addr_ = pins.ar_addr;
    ar_last_id_ = pins.ar_id;
  }

  // WRITE ADDRESS AND DATA
  if (aw_pending_ && (!pins.aw_valid || pins.aw_addr != aw_last_addr_))
    report_.fail(cycle, "AW valid withdrawn or changed before ready");
  aw_pending_ = false;
  if (pins.aw_valid && aw_ready_) {
    events++;
    uint32_t span_end = (pins.aw_addr & ~31u) + 32u * (pins.aw_len + 1);
    if (pins.aw_id != 0 || pins.aw_size != 5 || pins.aw_burst != 1 || pins.aw_len > 3 ||
        span_end > (pins.aw_addr & ~127u) + 128) {
      std::snprintf(text, sizeof(text), "AW id %u addr %08x len %u size %u burst %u is not a burst within one line",
                    pins.aw_id, pins.aw_addr, pins.aw_len, pins.aw_size, pins.aw_burst);
      report_.fail(cycle, text);
    }
    if (options_.trace)
      std::printf("%8llu aw    addr %08x len %u\n", static_cast<unsigned long long>(cycle), pins.aw_addr, pins.aw_len);
    addresses_.push_back(Address{pins.aw_addr, pins.aw_len});
  } else if (pins.aw_valid) {
    aw_pending_ = true;
    aw_last_addr_ = pins.aw_addr;
  }
  if (w_pending_ && (!pins.w_valid || pins.w_strb != w_last_strb_))
    report_.fail(cycle, "W valid withdrawn or changed before ready");
  w_pending_ = false;
  if (pins.w_valid && w_ready_) {
    events++;
    WriteBeat beat;
    std::memcpy(beat.data.data(), pins.w_data, 32);
    beat.strb = pins.w_strb;
    beat.last = pins.w_last;
    write_data_.push_back(beat);
    write_beats++;
  } else if (pins.w_valid) {
    w_pending_ = true;
    w_last_strb_ = pins.w_strb;
  }
  complete_writes(cycle);

  // READ DATA AND WRITE RESPONSE
  if (r_valid_) {
    if (!pins.r_ready) {
      report_.fail(cycle, "R beat not accepted: the core must not backpressure R");
    } else {
      events++;
      Read& read = reads_[static_cast<size_t>(current_)];
      read_beats++;
      if (first_read_beat == 0) first_read_beat = cycle;
      last_read_beat = cycle;
      beat_cycles_.push_back(cycle);
      read.beat++;
      if (read.beat == 4 && options_.trace)
        std::printf("%8llu rlast id %u addr %08x\n", static_cast<unsigned long long>(cycle), read.id, read.addr);
      if (read.beat == 4) {
        if (read.id < kReadIds) last_rlast_[read.id] = cycle;
        if (read.id < 32) ar_to_rlast_.add(cycle - read.accepted);
        reads_.erase(reads_.begin() + current_);
        current_ = -1;
      }
    }
  }
  if (b_valid_) {
    if (!pins.b_ready) {
      report_.fail(cycle, "B not accepted: the core must not backpressure B");
    } else {
      events++;
      responses_.pop_front();
    }
  }
}

void AxiSlave::complete_writes(uint64_t cycle) {
  while (!addresses_.empty() && write_data_.size() >= addresses_.front().len + 1) {
    Address address = addresses_.front();
    addresses_.pop_front();
    uint32_t base = address.addr & ~31u;
    bool error = false;
    uint32_t resp = 0;
    for (uint32_t k = 0; k <= address.len; k++) {
      const WriteBeat& beat = write_data_[k];
      if (beat.last != (k == address.len)) report_.fail(cycle, "WLAST does not mark the last beat of the burst");
      if (k == 0 && (beat.strb & ((1u << (address.addr & 31)) - 1)) != 0)
        report_.fail(cycle, "W strobes below the unaligned start address");
      for (uint32_t i = 0; i < 32; i++) {
        if (!((beat.strb >> i) & 1)) continue;
        for (const AddrRange& range : write_errors_) {
          if (range.overlaps(base + 32 * k + i, 1)) {
            error = true;
            resp = range.resp;
          }
        }
      }
    }
    for (uint32_t k = 0; k <= address.len; k++) {
      const WriteBeat& beat = write_data_.front();
      if (!error) {
        for (uint32_t i = 0; i < 32; i++) {
          if (!((beat.strb >> i) & 1)) continue;
          uint32_t addr = base + 32 * k + i;
          memory_.write8(addr, beat.data[i]);
          if (on_write) on_write(addr);
        }
        // one history entry per word, after all of its bytes are written
        for (uint32_t word = 0; word < 32; word += 4)
          if (((beat.strb >> word) & 0xF) != 0) history_.record(base + 32 * k + word, 4, memory_);
      }
      write_data_.pop_front();
    }
    uint64_t ready = cycle + latency(options_.write_latency, write_serial_);
    if (!responses_.empty() && responses_.back().ready > ready) ready = responses_.back().ready;
    responses_.push_back(Response{resp, ready});
  }
}

// ATOMIC PORT
AtomSlave::AtomSlave(Memory& memory, const Options& options, const KernelImage& image, Report& report,
                     History& history, std::mt19937_64& rng)
    : memory_(memory), options_(options), report_(report), history_(history), rng_(rng) {
  errors_ = image.atomic_errors;
}

void AtomSlave::reset() {
  reservations_.clear();
  responses_.clear();
  rsp_valid_ = false;
  requests = 0;
}

void AtomSlave::clear_reservations(uint32_t addr, uint32_t bytes) {
  for (auto it = reservations_.begin(); it != reservations_.end();) {
    if (it->second < addr + bytes && it->second + 4 > addr) it = reservations_.erase(it);
    else ++it;
  }
}

void AtomSlave::drive(AtomPins& pins, uint64_t cycle) {
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  req_ready_ = coin(rng_) < options_.atom_ready;
  rsp_valid_ = !responses_.empty() && responses_.front().ready <= cycle;
  pins.req_ready = req_ready_;
  pins.rsp_valid = rsp_valid_;
  pins.rsp_data = rsp_valid_ ? responses_.front().data : 0;
  pins.rsp_err = rsp_valid_ && responses_.front().error;
}

void AtomSlave::sample(const AtomPins& pins, uint64_t cycle, bool in_reset) {
  if (in_reset) return;
  if (pins.req_valid && req_ready_) {
    events++;
    requests++;
    AtomicEvent event{pins.req_id, static_cast<uint8_t>(pins.req_op), pins.req_addr, pins.req_data, 0, false};
    if (pins.req_op > AMO_MAXU || (pins.req_addr & 3) != 0) {
      char text[120];
      std::snprintf(text, sizeof(text), "atomic request op %u addr %08x is not a valid word operation",
                    pins.req_op, pins.req_addr);
      report_.fail(cycle, text);
    }
    for (const AddrRange& range : errors_)
      if (range.overlaps(event.addr, 4)) event.error = true;
    if (!event.error) {
      uint32_t old = memory_.read32(event.addr);
      if (event.op == AMO_LR) {
        reservations_[event.id] = event.addr;
        event.response = old;
      } else if (event.op == AMO_SC) {
        auto it = reservations_.find(event.id);
        bool success = it != reservations_.end() && it->second == event.addr;
        reservations_.erase(event.id);
        if (success) {
          memory_.write32(event.addr, event.data);
          uint32_t own = event.id;
          for (auto r = reservations_.begin(); r != reservations_.end();) {
            if (r->second == event.addr && r->first != own) r = reservations_.erase(r);
            else ++r;
          }
        }
        event.response = success ? 0 : 1;
      } else {
        memory_.write32(event.addr, amo_apply(event.op, old, event.data));
        for (auto r = reservations_.begin(); r != reservations_.end();) {
          if (r->second == event.addr && r->first != event.id) r = reservations_.erase(r);
          else ++r;
        }
        event.response = old;
      }
      history_.record(event.addr, 4, memory_);
    }
    uint64_t extra = options_.jitter > 0 ? rng_() % static_cast<uint64_t>(options_.jitter + 1) : 0;
    if (options_.latency_sweep > 0) extra += serial_++ % static_cast<uint64_t>(options_.latency_sweep);
    uint64_t ready = cycle + static_cast<uint64_t>(options_.atomic_latency) + extra;
    if (!responses_.empty() && responses_.back().ready > ready) ready = responses_.back().ready;
    responses_.push_back(Response{event.response, event.error, ready});
    if (options_.trace)
      std::printf("%8llu atom  id %u op %u addr %08x\n", static_cast<unsigned long long>(cycle), event.id, event.op,
                  event.addr);
    if (on_atomic) on_atomic(event);
  }
  if (rsp_valid_) {
    if (!pins.rsp_ready) {
      report_.fail(cycle, "atomic response not accepted: the core keeps rsp_ready high");
    } else {
      events++;
      if (options_.trace) std::printf("%8llu atomr\n", static_cast<unsigned long long>(cycle));
      responses_.pop_front();
    }
  }
}

}  // namespace sct
