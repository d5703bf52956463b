// Memory model self-test

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

#include "axi_slave.h"

namespace {

struct Violation : std::runtime_error {
  using std::runtime_error::runtime_error;
};

int failures = 0;

void check(bool ok, const std::string& what) {
  if (!ok) {
    ++failures;
    std::printf("  mismatch: %s\n", what.c_str());
  }
}

struct Bench {
  SparseMemory memory;
  std::vector<std::string> violations;
  std::vector<WriteDone> writes;
  AxiSlave port;
  uint64_t cycle = 0;

  explicit Bench(PortConfig config)
      : port(config, memory,
             PortHooks{[this](const std::string& m) { violations.push_back(m); },
                       [](uint64_t lo, uint64_t hi) { return lo >= 0x10000 && hi <= 0x40000; },
                       [](uint64_t addr) { return addr >= 0x20000 && addr < 0x30000; }, nullptr, nullptr,
                       nullptr, [this](const WriteDone& d) { writes.push_back(d); }},
             7) {
    step(ReadPins{}, WritePins{});
  }

  void step(const ReadPins& read, const WritePins& write) {
    port.sample(read, write, false, cycle);
    ++cycle;
    port.advance(cycle);
  }
};

struct Burst {
  uint32_t id;
  uint64_t addr;
  uint32_t len;
};

void test_reads() {
  std::printf("reads: 64 bursts on 8 IDs, latency 20 to 60, rready always high\n");
  PortConfig config;
  config.name = "gather";
  config.read_latency_min = 20;
  config.read_latency_max = 60;
  config.r_gap = 0;
  config.rready_always = true;
  Bench bench(config);
  for (uint64_t a = 0x10000; a < 0x20000; a += 4) bench.memory.write32(a, static_cast<uint32_t>(a * 2654435761u));

  std::vector<Burst> bursts;
  for (uint32_t i = 0; i < 64; ++i) bursts.push_back({i % 8, 0x10000 + 0x100 * i + 4 * (i % 16), i % 5});
  bench.port.config().unique_ids = false;
  size_t issued = 0;
  std::map<uint32_t, std::vector<size_t>> order;
  std::map<uint32_t, uint32_t> beat_of;
  std::map<uint32_t, size_t> next_of;
  std::vector<uint32_t> ids_seen;
  uint64_t first_cycle[64] = {};
  uint64_t issue_cycle[64] = {};
  size_t beats = 0;
  size_t total = 0;
  for (auto& b : bursts) total += b.len + 1;

  while (beats < total && bench.cycle < 5000) {
    ReadPins pins;
    pins.rready = true;
    if (issued < bursts.size()) {
      const Burst& b = bursts[issued];
      pins.arvalid = true;
      pins.arid = b.id;
      pins.araddr = b.addr;
      pins.arlen = b.len;
      pins.arsize = 6;
      pins.arburst = 1;
  pins.arcache = 2;
      pins.arcache = 2;
    }
    bool ar = pins.arvalid && bench.port.outputs().arready;
    const SlaveOutputs out = bench.port.outputs();
    bench.step(pins, WritePins{});
    if (ar) {
      order[bursts[issued].id].push_back(issued);
      issue_cycle[issued] = bench.cycle;
      ++issued;
    }
    if (out.rvalid) {
      size_t index = order[out.rid][next_of[out.rid]];
      const Burst& b = bursts[index];
      uint32_t beat = beat_of[out.rid]++;
      if (beat == 0) first_cycle[index] = bench.cycle;
      uint64_t base = (b.addr & ~63ull) + 64ull * beat;
      for (unsigned lane = (beat == 0 ? b.addr & 63 : 0); lane < 64; lane += 4) {
        uint32_t word;
        std::memcpy(&word, out.rdata + lane, 4);
        check(word == bench.memory.read32(base + lane), "read data");
      }
      check(out.rlast == (beat == b.len), "RLAST placement");
      if (beat == b.len) {
        beat_of[out.rid] = 0;
        ++next_of[out.rid];
      }
      if (ids_seen.empty() || ids_seen.back() != out.rid) ids_seen.push_back(out.rid);
      ++beats;
    }
  }
  check(beats == total, "every beat returned");
  bool reordered = false;
  for (size_t i = 1; i < bursts.size(); ++i) {
    if (first_cycle[i] < first_cycle[i - 1]) reordered = true;
  }
  check(reordered, "bursts of different IDs return out of issue order");
  check(ids_seen.size() > 64, "beats of different IDs interleave");
  for (size_t i = 0; i < bursts.size(); ++i) {
    check(first_cycle[i] >= issue_cycle[i] + 20, "latency at least the minimum");
  }
  check(bench.violations.empty(), "no violation on legal traffic");
}

void test_errors_and_rules() {
  std::printf("reads: error injection on the last beat, 4 KB crossing, unstable AR, stalled R\n");
  PortConfig config;
  config.name = "mem";
  config.beat_bytes = 32;
  config.expected_size = 5;
  config.read_latency_min = 2;
  config.read_latency_max = 4;
  config.r_gap = 0;
  config.ar_ready = 1.0;
  config.rready_always = true;
  Bench bench(config);
  ErrorRule rule;
  rule.lo = 0x11000;
  rule.hi = 0x11040;
  rule.resp = kRespDecerr;
  rule.beat = -2;
  bench.port.rules().push_back(rule);

  ReadPins pins;
  pins.arvalid = true;
  pins.araddr = 0x11000;
  pins.arlen = 2;
  pins.arsize = 5;
  pins.arburst = 1;
  pins.arcache = 2;
  pins.rready = true;
  bench.step(pins, WritePins{});
  pins.arvalid = false;
  std::vector<uint8_t> resp;
  for (int i = 0; i < 20; ++i) {
    if (bench.port.outputs().rvalid) resp.push_back(bench.port.outputs().rresp);
    bench.step(pins, WritePins{});
  }
  check(resp.size() == 3 && resp[0] == 0 && resp[1] == 0 && resp[2] == kRespDecerr, "DECERR on the last beat only");
  check(bench.violations.empty(), "no violation on a legal read");
  check(bench.port.rules()[0].hits == 1, "rule fired once");

  // Burst that crosses 4 KB
  pins.arvalid = true;
  pins.araddr = 0x11FE0;
  pins.arlen = 1;
  bench.step(pins, WritePins{});
  check(!bench.violations.empty(), "4 KB crossing flagged");
  bench.violations.clear();

  // Read outside the given memory
  pins.araddr = 0x50000;
  pins.arlen = 0;
  bench.step(pins, WritePins{});
  check(!bench.violations.empty(), "read outside the given memory flagged");
  bench.violations.clear();

  // AR changed while waiting
  bench.port.config().ar_ready = 0.0;
  for (int i = 0; i < 4; ++i) bench.step(pins, WritePins{});
  pins.araddr = 0x11100;
  pins.arvalid = true;
  bench.step(pins, WritePins{});
  bench.step(pins, WritePins{});
  pins.araddr = 0x11200;
  bench.step(pins, WritePins{});
  check(!bench.violations.empty(), "AR change before ARREADY flagged");
  bench.violations.clear();

  // R stalled on a port that must take every beat
  bench.violations.clear();
  bench.port.config().ar_ready = 1.0;
  pins.arid = 3;
  pins.arvalid = true;
  pins.araddr = 0x11300;
  bench.step(pins, WritePins{});
  pins.arvalid = false;
  pins.rready = false;
  for (int i = 0; i < 10; ++i) bench.step(pins, WritePins{});
  bool stalled = false;
  for (const auto& v : bench.violations) stalled = stalled || v.find("RREADY") != std::string::npos;
  check(stalled, "RREADY low with a beat offered flagged");
}

void test_writes() {
  std::printf("writes: W ahead of AW, strobes, WLAST, write window, B latency\n");
  PortConfig config;
  config.name = "mem";
  config.beat_bytes = 32;
  config.expected_size = 5;
  config.has_write = true;
  config.aw_ready = 1.0;
  config.w_ready = 1.0;
  config.b_gap = 0;
  config.write_latency_min = 5;
  config.write_latency_max = 5;
  Bench bench(config);

  // Two W beats first, then their AW
  WritePins pins;
  pins.bready = true;
  pins.wvalid = true;
  for (int i = 0; i < 32; ++i) pins.wdata[i] = static_cast<uint8_t>(i + 1);
  pins.wstrb = 0xFFFFFFF0ull;
  bench.step(ReadPins{}, pins);
  pins.wstrb = 0x0000000Full;
  pins.wlast = true;
  bench.step(ReadPins{}, pins);
  pins.wvalid = false;
  pins.awvalid = true;
  pins.awaddr = 0x20004;
  pins.awlen = 1;
  pins.awsize = 5;
  pins.awburst = 1;
  pins.awcache = 2;
  bench.step(ReadPins{}, pins);
  pins.awvalid = false;
  for (int i = 0; i < 10; ++i) bench.step(ReadPins{}, pins);
  check(bench.violations.empty(), "legal write raised no violation");
  check(bench.memory.read8(0x20004) == 5 && bench.memory.read8(0x2001F) == 32, "first beat bytes");
  check(bench.memory.read8(0x20020) == 1 && bench.memory.read8(0x20024) == 0, "second beat strobes");
  check(bench.memory.read8(0x20003) == 0, "unstrobed byte kept");
  check(bench.writes.size() == 1 && bench.writes[0].lo == 0x20004 && bench.writes[0].hi == 0x20024, "B reported");

  // WLAST early, and a write outside the window
  pins.awvalid = true;
  pins.awaddr = 0x20100;
  pins.awlen = 1;
  pins.wvalid = true;
  pins.wlast = true;
  pins.wstrb = 0xF;
  bench.step(ReadPins{}, pins);
  check(!bench.violations.empty(), "early WLAST flagged");
  bench.violations.clear();
  pins.awaddr = 0x30000;
  pins.awlen = 0;
  bench.step(ReadPins{}, pins);
  bench.step(ReadPins{}, pins);
  check(!bench.violations.empty(), "write outside the window flagged");
}

void test_stalls() {
  std::printf("stalls: bursts of 16 to 20 cycles on AR and R\n");
  PortConfig config;
  config.name = "gather";
  config.read_latency_min = 2;
  config.read_latency_max = 4;
  config.r_gap = 0;
  config.ar_ready = 1.0;
  config.rready_always = true;
  config.unique_ids = false;
  config.stall_rate = 0.05;
  config.stall_min = 16;
  config.stall_max = 20;
  Bench bench(config);

  uint32_t issued = 0, beats = 0, run = 0, gap = 0, longest_gap = 0;
  unsigned short_runs = 0, long_runs = 0;
  bool mid_burst = false;
  while (issued < 200 && bench.cycle < 20000) {
    ReadPins pins;
    pins.rready = true;
    pins.arvalid = true;
    pins.arid = issued % 8;
    pins.araddr = 0x10000 + 0x100 * (issued % 64);
    pins.arlen = 3;
    pins.arsize = 6;
    pins.arburst = 1;
    pins.arcache = 2;
    const SlaveOutputs out = bench.port.outputs();
    bench.step(pins, WritePins{});
    if (out.arready) {
      ++issued;
      if (run > 0) (run < 16 ? short_runs : long_runs) += 1;
      run = 0;
    } else {
      ++run;
    }
    if (out.rvalid) {
      ++beats;
      longest_gap = std::max(longest_gap, gap);
      gap = 0;
      mid_burst = !out.rlast;
    } else if (mid_burst) {
      ++gap;
    }
  }
  for (int i = 0; i < 2000; ++i) {
    ReadPins pins;
    pins.rready = true;
    if (bench.port.outputs().rvalid) ++beats;
    bench.step(pins, WritePins{});
  }
  check(issued == 200 && beats == 800, "every burst issued and returned under stalls");
  check(long_runs > 0 && short_runs == 0, "ARREADY low only in runs of at least 16 cycles");
  check(longest_gap >= 16, "a gap of 16 cycles inside a burst");
  check(bench.violations.empty(), "no violation under stalls");
}

void test_stall_mask() {
  std::printf("stall mask: R stalls of 150 to 200 cycles only, AR accepted throughout\n");
  PortConfig config;
  config.name = "gather";
  config.read_latency_min = 2;
  config.read_latency_max = 4;
  config.r_gap = 0;
  config.ar_ready = 1.0;
  config.rready_always = true;
  config.unique_ids = false;
  config.stall_rate = 0.01;
  config.stall_min = 150;
  config.stall_max = 200;
  config.stall_mask = 1u << kStallR;
  Bench bench(config);

  uint32_t issued = 0, refused = 0, silent = 0, longest_silence = 0;
  while (bench.cycle < 20000) {
    ReadPins pins;
    pins.rready = true;
    pins.arvalid = true;
    pins.arid = issued % 8;
    pins.araddr = 0x10000 + 0x100 * (issued % 64);
    pins.arlen = 0;
    pins.arsize = 6;
    pins.arburst = 1;
    pins.arcache = 2;
    const SlaveOutputs out = bench.port.outputs();
    bench.step(pins, WritePins{});
    out.arready ? ++issued : ++refused;
    silent = out.rvalid ? 0 : silent + 1;
    longest_silence = std::max(longest_silence, silent);
  }
  const StallStats& ar = bench.port.stall_stats(kStallAr);
  const StallStats& r = bench.port.stall_stats(kStallR);
  check(refused == 0 && ar.bursts == 0, "no AR stall outside the mask");
  check(r.bursts > 10 && longest_silence >= 150, "R stalls of at least 150 cycles");
  check(r.felt == r.cycles && r.longest_felt >= 150, "every R stall cycle felt with reads outstanding");
  check(r.patterns > 10, "R stalls counted as flow patterns");
  check(bench.violations.empty(), "no violation under masked stalls");
}

void test_strays() {
  std::printf("strays: R beats and B responses with IDs that are not outstanding\n");
  PortConfig config;
  config.name = "mem";
  config.beat_bytes = 32;
  config.expected_size = 5;
  config.has_write = true;
  config.read_latency_min = 2;
  config.read_latency_max = 30;
  config.write_latency_min = 2;
  config.write_latency_max = 30;
  config.ar_ready = config.aw_ready = config.w_ready = 1.0;
  config.r_gap = 0;
  config.b_gap = 0;
  config.unique_ids = false;
  config.stray_rate = 0.05;
  config.stray_id_limit = 16;
  Bench bench(config);

  std::map<uint32_t, int> reads_out, writes_out;
  unsigned stray_r = 0, stray_b = 0, real_r = 0, real_b = 0, same_cycle = 0;
  uint32_t next_read = 0, next_write = 0, next_data = 0;
  for (uint32_t i = 0; i < 3000; ++i) {
    ReadPins read;
    read.rready = true;
    read.arvalid = next_read < 1000 && i >= 3 * next_read;
    read.arid = next_read % 4;
    read.araddr = 0x10000 + 0x40 * (next_read % 64);
    read.arlen = 1;
    read.arsize = 5;
    read.arburst = 1;
    read.arcache = 2;
    WritePins write;
    write.bready = true;
    write.awvalid = next_write < 600 && i >= 5 * next_write;
    write.wvalid = write.wlast = next_data < 600 && next_data <= next_write;
    write.awid = next_write % 4;
    write.awaddr = 0x20000 + 0x20 * (next_write % 64);
    write.awsize = 5;
    write.awburst = 1;
    write.awcache = 2;
    write.wstrb = 0xF;
    const SlaveOutputs out = bench.port.outputs();
    bench.step(read, write);

    // A stray carries an ID with nothing outstanding, and no request is accepted beside it
    if (out.rvalid) {
      if (reads_out[out.rid] == 0) {
        ++stray_r;
        same_cycle += read.arvalid && out.arready;
      } else {
        ++real_r;
        if (out.rlast) --reads_out[out.rid];
      }
    }
    if (out.bvalid) {
      if (writes_out[out.bid] == 0) {
        ++stray_b;
        same_cycle += write.awvalid && out.awready;
      } else {
        ++real_b;
        --writes_out[out.bid];
      }
    }
    if (read.arvalid && out.arready) {
      ++reads_out[read.arid];
      ++next_read;
    }
    if (write.awvalid && out.awready) {
      ++writes_out[write.awid];
      ++next_write;
    }
    if (write.wvalid && out.wready) ++next_data;
  }
  check(stray_r > 10 && stray_b > 10, "stray R beats and B responses offered");
  check(same_cycle == 0, "no request accepted in the cycle of a stray");
  check(bench.port.stray_reads() == stray_r && bench.port.stray_writes() == stray_b, "stray counts");
  check(real_r > 1000 && real_b > 400, "real responses continue beside strays");
  check(bench.violations.empty(), "no violation with strays");
}

ReadPins gather_read(uint32_t id, uint64_t addr, uint32_t len) {
  ReadPins pins;
  pins.arvalid = true;
  pins.arid = id;
  pins.araddr = addr;
  pins.arlen = len;
  pins.arsize = 6;
  pins.arburst = 1;
  pins.arcache = 2;
  pins.rready = true;
  return pins;
}

PortConfig gather_config() {
  PortConfig config;
  config.name = "gather";
  config.read_latency_min = 5;
  config.read_latency_max = 5;
  config.r_gap = 0;
  config.ar_ready = 1.0;
  config.rready_always = true;
  return config;
}

// Step with RREADY high until the burst's last beat is offered, without taking it
bool offer_last_beat(Bench& bench, uint32_t id) {
  ReadPins idle;
  idle.rready = true;
  for (int i = 0; i < 40; ++i) {
    const SlaveOutputs& out = bench.port.outputs();
    if (out.rvalid && out.rlast && out.rid == id) return true;
    bench.step(idle, WritePins{});
  }
  return false;
}

void test_id_reuse() {
  std::printf("reads: an ID issued again in the cycle after its last beat, in the same cycle, and too early\n");

  // Reuse in the cycle after the last beat is accepted
  {
    Bench bench(gather_config());
    for (uint64_t a = 0x10000; a < 0x11000; a += 4) bench.memory.write32(a, static_cast<uint32_t>(a));
    bench.step(gather_read(4, 0x10040, 1), WritePins{});
    check(offer_last_beat(bench, 4), "last beat of the first burst offered");
    ReadPins idle;
    idle.rready = true;
    bench.step(idle, WritePins{});
    bench.step(gather_read(4, 0x10100, 0), WritePins{});
    int beats = 0;
    for (int i = 0; i < 20; ++i) {
      const SlaveOutputs& out = bench.port.outputs();
      if (out.rvalid && out.rid == 4) {
        ++beats;
        uint32_t word;
        std::memcpy(&word, out.rdata, 4);
        check(out.rlast && word == 0x10100, "second burst is one beat of its own address");
      }
      bench.step(idle, WritePins{});
    }
    check(beats == 1, "second burst returned once");
    check(bench.violations.empty(), "reuse in the cycle after the last beat accepted");
  }

  // Reuse in the cycle the last beat is accepted
  {
    Bench bench(gather_config());
    bench.step(gather_read(9, 0x10000, 0), WritePins{});
    check(offer_last_beat(bench, 9), "last beat offered");
    bench.step(gather_read(9, 0x10200, 0), WritePins{});
    check(bench.violations.size() == 1, "reuse in the cycle of the last beat flagged");
  }

  // Reuse with a beat still to come
  {
    Bench bench(gather_config());
    bench.step(gather_read(2, 0x10000, 2), WritePins{});
    ReadPins idle;
    idle.rready = true;
    for (int i = 0; i < 20 && !bench.port.outputs().rvalid; ++i) bench.step(idle, WritePins{});
    bench.step(idle, WritePins{});
    bench.step(gather_read(2, 0x10400, 0), WritePins{});
    check(bench.violations.size() == 1, "reuse with beats left flagged");
  }
}

void test_quick_reads() {
  std::printf("reads: a third of 60 bursts on quick latency\n");
  PortConfig config = gather_config();
  config.read_latency_min = 200;
  config.read_latency_max = 300;
  config.quick_share = 0.33;
  config.quick_latency_min = 2;
  config.quick_latency_max = 6;
  Bench bench(config);

  // Issue one burst a cycle on its own ID, then collect first-beat latencies
  std::vector<uint64_t> issued(60), first(60, 0);
  ReadPins idle;
  idle.rready = true;
  for (uint32_t id = 0; id < 60; ++id) {
    issued[id] = bench.cycle;
    const SlaveOutputs& out = bench.port.outputs();
    if (out.rvalid && first[out.rid] == 0) first[out.rid] = bench.cycle;
    bench.step(gather_read(id, 0x10000 + 64 * id, 0), WritePins{});
  }
  for (int i = 0; i < 400; ++i) {
    const SlaveOutputs& out = bench.port.outputs();
    if (out.rvalid && first[out.rid] == 0) first[out.rid] = bench.cycle;
    bench.step(idle, WritePins{});
  }
  uint64_t quick = 0, slow = 0, missing = 0;
  for (uint32_t id = 0; id < 60; ++id) {
    if (first[id] == 0) {
      ++missing;
      continue;
    }
    uint64_t wait = first[id] - issued[id];
    quick += wait <= 6 + 60;
    slow += wait >= 200;
  }
  check(missing == 0, "every burst returned");
  check(quick == bench.port.quick_bursts() && quick + slow == 60, "quick bursts back early, the rest late");
  check(quick >= 10 && quick <= 30, "about a third of the bursts quick");
  check(bench.violations.empty(), "no violation with quick reads");
}

}  // namespace

int main() {
  test_reads();
  test_errors_and_rules();
  test_writes();
  test_stalls();
  test_stall_mask();
  test_strays();
  test_id_reuse();
  test_quick_reads();
  if (failures) {
    std::printf("FAIL: axi_memory_selftest %d mismatches\n", failures);
    return 1;
  }
  std::printf("PASS: axi_memory_selftest\n");
  return 0;
}
