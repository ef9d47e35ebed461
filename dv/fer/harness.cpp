#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vcfec_top.h"
#include "verilated.h"

namespace {

// REGISTERS
constexpr uint32_t REG_ID = 0x000;
constexpr uint32_t REG_CAP = 0x004;
constexpr uint32_t REG_CTRL = 0x008;
constexpr uint32_t REG_LLR_SCALE = 0x010;
constexpr uint32_t REG_STAT_JOBS = 0x060;
constexpr uint32_t REG_STAT_RETRIES = 0x070;
constexpr uint32_t REG_STAT_RETRY_OK = 0x074;
constexpr uint32_t REG_DEC_BASE_LO = 0x100;
constexpr uint32_t REG_DEC_BASE_HI = 0x104;
constexpr uint32_t REG_DEC_SIZE = 0x108;
constexpr uint32_t REG_DEC_PROD = 0x10C;
constexpr uint32_t REG_CPL_BASE_LO = 0x160;
constexpr uint32_t REG_CPL_BASE_HI = 0x164;
constexpr uint32_t REG_CPL_SIZE = 0x168;
constexpr uint32_t REG_CPL_CONS = 0x170;
constexpr uint32_t REG_RNTI0 = 0x200;
constexpr uint32_t REG_TAIL = 0x300;
constexpr uint32_t TAIL_STRIDE = 32;
constexpr uint32_t CTRL_DEC_EN = 0x1;
constexpr uint32_t CTRL_CPL_EN = 0x8;
constexpr uint32_t RNTI_ENABLE = 1u << 16;
constexpr uint32_t RNTI_MASK_ENTRY0 = 0x1;
constexpr uint32_t ID_VALUE = 0xCFEC0101;
constexpr uint32_t UNIT_SCALE = 0x001;  // FACTOR 1, SHIFT 0
constexpr uint32_t CAP_TAIL = 0x8;
constexpr uint32_t CAP_RETRY = 0x40;
constexpr int RETRIES_MAX = 8;
constexpr uint32_t DESC_TAIL_EN = 1u << 26;
constexpr int TAIL_S_MAX = 8;

// Entry 5 rather than 0, so that a wrong entry stride reads an empty entry and
// the frames disagree with the model.
constexpr int TAIL_ENTRY = 5;

// MEMORY LAYOUT
constexpr uint64_t MEMORY_BYTES = 4u << 20;
constexpr uint64_t DEC_RING = 0x10000;
constexpr uint64_t CPL_RING = 0x20000;
constexpr uint64_t LLR_BUFFERS = 0x100000;
constexpr uint64_t OUT_BUFFERS = 0x200000;
constexpr uint64_t LLR_STRIDE = 0x2000;
constexpr uint64_t OUT_STRIDE = 0x100;
constexpr int DEC_LOG2 = 5;
constexpr int CPL_LOG2 = 6;
constexpr int DEC_SLOTS = 1 << DEC_LOG2;
constexpr int CPL_SLOTS = 1 << CPL_LOG2;
constexpr int IN_FLIGHT = DEC_SLOTS - 1;

constexpr int READ_LATENCY = 20;
constexpr int WRITE_LATENCY = 10;
constexpr uint64_t WATCHDOG_CYCLES = 200000;

[[noreturn]] void fatal(const std::string& message) {
  std::fprintf(stderr, "harness: %s\n", message.c_str());
  std::exit(2);
}

struct Burst {
  uint64_t address;
  int beats;
  int done;
  int id;
  uint64_t ready_cycle;
};

struct Response {
  int id;
  uint64_t ready_cycle;
};

struct WriteBeat {
  uint32_t data[4];
  uint16_t strobe;
  bool last;
};

struct LiteAccess {
  bool write;
  uint32_t offset;
  uint32_t data;
};

struct TailEntry {
  bool enabled = false;
  int t = 0;
  int forks = 0;
  std::vector<int> s;
};

class Bench {
 public:
  Bench(int link, int a, int e, int rnti, int retries, const TailEntry& tail)
      : link_(link), a_(a), e_(e), rnti_(rnti), retries_(retries), tail_(tail) {
    memory_.assign(MEMORY_BYTES, 0);
    top_ = std::make_unique<Vcfec_top>();
    idle_inputs();
    top_->i_rst_n = 0;
  }

  ~Bench() { top_->final(); }

  void reset() {
    for (int i = 0; i < 8; i++) step();
    top_->i_rst_n = 1;
    for (int i = 0; i < 2; i++) step();
  }

  void setup() {
    uint32_t id = lite_read(REG_ID);
    if (id != ID_VALUE) fatal("ID register reads " + hex(id));
    lite_write(REG_LLR_SCALE, UNIT_SCALE);
    if (link_ == 0) lite_write(REG_RNTI0, static_cast<uint32_t>(rnti_) | RNTI_ENABLE);
    lite_write(REG_DEC_BASE_LO, static_cast<uint32_t>(DEC_RING));
    lite_write(REG_DEC_BASE_HI, 0);
    lite_write(REG_DEC_SIZE, DEC_LOG2);
    lite_write(REG_CPL_BASE_LO, static_cast<uint32_t>(CPL_RING));
    lite_write(REG_CPL_BASE_HI, 0);
    lite_write(REG_CPL_SIZE, CPL_LOG2);
    if (tail_.enabled) program_tail();
    if (retries_ > 0) {
      uint32_t cap = lite_read(REG_CAP);
      if (!(cap & CAP_RETRY)) fatal("CAP reads " + hex(cap) + ", no retries in this build");
    }
    lite_write(REG_CTRL, CTRL_DEC_EN | CTRL_CPL_EN);
  }

  // Every frame is posted on the decode ring, and its record is read back in
  // ring order, which the interface guarantees for one ring.
  void run(const std::vector<int8_t>& llrs, int frames) {
    int posted = 0;
    int collected = 0;
    int producer = 0;
    int record_slot = 0;
    uint32_t phase = 1;
    uint64_t last_progress = cycle_;
    bool doorbell_due = false;
    bool consumer_due = false;

    while (collected < frames) {
      // POST
      while (posted < frames && posted - collected < IN_FLIGHT) {
        post(producer, posted, &llrs[static_cast<size_t>(posted) * e_]);
        producer = (producer + 1) % DEC_SLOTS;
        posted++;
        doorbell_due = true;
      }
      if (doorbell_due && lite_.empty() && !lite_busy_) {
        lite_.push_back({true, REG_DEC_PROD, static_cast<uint32_t>(producer)});
        doorbell_due = false;
      }

      // COLLECT
      uint64_t record = CPL_RING + 16 * static_cast<uint64_t>(record_slot);
      uint32_t word0 = peek_word(record);
      if ((word0 >> 31) == phase) {
        collect(collected, collected % DEC_SLOTS, record);
        collected++;
        record_slot = (record_slot + 1) % CPL_SLOTS;
        if (record_slot == 0) phase ^= 1;
        consumer_due = true;
        last_progress = cycle_;
      }
      if (consumer_due && lite_.empty() && !lite_busy_) {
        lite_.push_back({true, REG_CPL_CONS, static_cast<uint32_t>(record_slot)});
        consumer_due = false;
      }

      step();
      if (cycle_ - last_progress > WATCHDOG_CYCLES)
        fatal("watchdog: no record for " + std::to_string(WATCHDOG_CYCLES) + " cycles after " +
              std::to_string(collected) + " of " + std::to_string(frames) + " frames");
    }

    // STAT_JOBS counts a record once its B response is in
    while (!lite_.empty() || lite_busy_ || !writes_.empty() || !responses_.empty()) step();
    for (int i = 0; i < 16; i++) step();
    uint32_t jobs = lite_read(REG_STAT_JOBS);
    if (jobs != static_cast<uint32_t>(frames))
      fatal("STAT_JOBS reads " + std::to_string(jobs) + " after " + std::to_string(frames) + " frames");
    std::printf("cycles %llu\n", static_cast<unsigned long long>(cycle_));
    std::printf("stats retries %u retry_ok %u\n", lite_read(REG_STAT_RETRIES), lite_read(REG_STAT_RETRY_OK));
  }

 private:
  // SOFTWARE
  void program_tail() {
    uint32_t cap = lite_read(REG_CAP);
    if (!(cap & CAP_TAIL)) fatal("CAP reads " + hex(cap) + ", no tail mode in this build");

    uint32_t word[5] = {};
    word[0] = (static_cast<uint32_t>(tail_.t) & 0x7FF) | ((static_cast<uint32_t>(tail_.forks) & 0xF) << 12);
    for (size_t slot = 0; slot < tail_.s.size(); slot++) {
      uint32_t field = (static_cast<uint32_t>(tail_.s[slot]) & 0x3FF) | 0x8000;
      word[1 + slot / 2] |= field << (16 * (slot % 2));
    }

    uint32_t base = REG_TAIL + TAIL_STRIDE * TAIL_ENTRY;
    for (int i = 0; i < 5; i++) lite_write(base + 4 * i, word[i]);
    for (int i = 0; i < 5; i++) {
      uint32_t value = lite_read(base + 4 * i);
      if (value != word[i]) fatal("tail register " + hex(base + 4 * i) + " reads " + hex(value) + ", written " + hex(word[i]));
    }
  }

  void post(int slot, int frame, const int8_t* llr) {
    uint64_t llr_address = LLR_BUFFERS + LLR_STRIDE * slot;
    uint64_t out_address = OUT_BUFFERS + OUT_STRIDE * slot;
    std::memcpy(&memory_[llr_address], llr, e_);
    std::memset(&memory_[out_address], 0, OUT_STRIDE);

    uint32_t word[8] = {};
    word[0] = (static_cast<uint32_t>(frame) & 0xFFFF) | (static_cast<uint32_t>(link_) << 25);
    if (tail_.enabled) word[0] |= DESC_TAIL_EN | (static_cast<uint32_t>(TAIL_ENTRY) << 28);
    word[1] = (static_cast<uint32_t>(a_) & 0x7FF) | ((static_cast<uint32_t>(retries_) & 0xF) << 12) |
              ((static_cast<uint32_t>(e_) & 0x3FFF) << 16);
    word[2] = link_ == 0 ? RNTI_MASK_ENTRY0 : 0;
    word[4] = static_cast<uint32_t>(llr_address);
    word[5] = static_cast<uint32_t>(llr_address >> 32);
    word[6] = static_cast<uint32_t>(out_address);
    word[7] = static_cast<uint32_t>(out_address >> 32);
    for (int i = 0; i < 8; i++) poke_word(DEC_RING + 32 * slot + 4 * i, word[i]);
  }

  void collect(int frame, int slot, uint64_t record) {
    uint32_t word[4];
    for (int i = 0; i < 4; i++) word[i] = peek_word(record + 4 * i);
    int ring = (word[0] >> 28) & 3;
    int index = (word[0] >> 16) & 0xFFF;
    int tag = word[0] & 0xFFFF;
    int status = word[1] & 0xFF;
    int cycles = word[2] >> 16;
    int attempt = (word[3] >> 8) & 0xF;
    if (ring != 0 || index != slot || tag != (frame & 0xFFFF))
      fatal("record for frame " + std::to_string(frame) + " holds ring " + std::to_string(ring) +
            " index " + std::to_string(index) + " tag " + std::to_string(tag));

    std::string payload;
    uint64_t out_address = OUT_BUFFERS + OUT_STRIDE * slot;
    for (int i = 0; i < (a_ + 7) / 8; i++) payload += hex_byte(memory_[out_address + i]);
    std::printf("frame %d status %d cycles %d attempt %d payload %s\n", frame, status, cycles, attempt,
                payload.c_str());
  }

  // AXI4-LITE MASTER
  void lite_write(uint32_t offset, uint32_t data) {
    lite_.push_back({true, offset, data});
    while (!lite_.empty() || lite_busy_) step();
  }

  uint32_t lite_read(uint32_t offset) {
    lite_.push_back({false, offset, 0});
    while (!lite_.empty() || lite_busy_) step();
    return lite_read_data_;
  }

  void lite_drive() {
    if (!lite_busy_ && !lite_.empty()) {
      LiteAccess access = lite_.front();
      lite_.pop_front();
      lite_busy_ = true;
      lite_write_access_ = access.write;
      if (access.write) {
        top_->i_axil_awvalid = 1;
        top_->i_axil_awaddr = access.offset;
        top_->i_axil_wvalid = 1;
        top_->i_axil_wdata = access.data;
        top_->i_axil_wstrb = 0xF;
      } else {
        top_->i_axil_arvalid = 1;
        top_->i_axil_araddr = access.offset;
      }
    }
    top_->i_axil_bready = 1;
    top_->i_axil_rready = 1;
  }

  void lite_sample() {
    if (top_->i_axil_awvalid && top_->o_axil_awready) lite_aw_done_ = true;
    if (top_->i_axil_wvalid && top_->o_axil_wready) lite_w_done_ = true;
    if (top_->i_axil_arvalid && top_->o_axil_arready) lite_ar_done_ = true;
    lite_b_fire_ = top_->o_axil_bvalid && top_->i_axil_bready;
    lite_r_fire_ = top_->o_axil_rvalid && top_->i_axil_rready;
    lite_response_ = lite_b_fire_ ? top_->o_axil_bresp : top_->o_axil_rresp;
    lite_r_data_ = top_->o_axil_rdata;
  }

  void lite_update() {
    if (lite_aw_done_) top_->i_axil_awvalid = 0;
    if (lite_w_done_) top_->i_axil_wvalid = 0;
    if (lite_ar_done_) top_->i_axil_arvalid = 0;
    if (!lite_busy_) return;
    if ((lite_write_access_ && lite_b_fire_) || (!lite_write_access_ && lite_r_fire_)) {
      if (lite_response_ != 0) fatal("AXI4-Lite access answered " + std::to_string(lite_response_));
      if (!lite_write_access_) lite_read_data_ = lite_r_data_;
      lite_busy_ = false;
      lite_aw_done_ = lite_w_done_ = lite_ar_done_ = false;
    }
  }

  // AXI4 MEMORY
  void check_range(uint64_t address, int beats) {
    if (address % 16 != 0 || address + 16 * static_cast<uint64_t>(beats) > MEMORY_BYTES)
      fatal("bus access of " + std::to_string(beats) + " beats at " + hex(address));
  }

  void memory_drive() {
    top_->i_axi_arready = 1;
    top_->i_axi_awready = 1;
    top_->i_axi_wready = 1;

    top_->i_axi_rvalid = 0;
    top_->i_axi_rlast = 0;
    if (!reads_.empty() && cycle_ >= reads_.front().ready_cycle) {
      const Burst& burst = reads_.front();
      uint64_t address = burst.address + 16 * static_cast<uint64_t>(burst.done);
      top_->i_axi_rvalid = 1;
      top_->i_axi_rid = burst.id;
      top_->i_axi_rresp = 0;
      top_->i_axi_rlast = burst.done + 1 == burst.beats;
      for (int i = 0; i < 4; i++) top_->i_axi_rdata[i] = peek_word(address + 4 * i);
    }

    top_->i_axi_bvalid = 0;
    if (!responses_.empty() && cycle_ >= responses_.front().ready_cycle) {
      top_->i_axi_bvalid = 1;
      top_->i_axi_bid = responses_.front().id;
      top_->i_axi_bresp = 0;
    }
  }

  void memory_sample() {
    ar_fire_ = top_->o_axi_arvalid && top_->i_axi_arready;
    ar_ = {top_->o_axi_araddr, top_->o_axi_arlen + 1, 0, top_->o_axi_arid,
           cycle_ + READ_LATENCY};
    r_fire_ = top_->i_axi_rvalid && top_->o_axi_rready;
    aw_fire_ = top_->o_axi_awvalid && top_->i_axi_awready;
    aw_ = {top_->o_axi_awaddr, top_->o_axi_awlen + 1, 0, top_->o_axi_awid, 0};
    w_fire_ = top_->o_axi_wvalid && top_->i_axi_wready;
    for (int i = 0; i < 4; i++) w_.data[i] = top_->o_axi_wdata[i];
    w_.strobe = top_->o_axi_wstrb;
    w_.last = top_->o_axi_wlast;
    b_fire_ = top_->i_axi_bvalid && top_->o_axi_bready;
  }

  void memory_update() {
    if (top_->o_axi_arvalid && (top_->o_axi_arsize != 4 || top_->o_axi_arburst != 1))
      fatal("read burst with size " + std::to_string(top_->o_axi_arsize));
    if (ar_fire_) {
      check_range(ar_.address, ar_.beats);
      reads_.push_back(ar_);
    }
    if (r_fire_ && ++reads_.front().done == reads_.front().beats) reads_.pop_front();
    if (aw_fire_) {
      check_range(aw_.address, aw_.beats);
      writes_.push_back(aw_);
    }
    if (w_fire_) write_data_.push_back(w_);
    while (!writes_.empty() && !write_data_.empty()) {
      Burst& burst = writes_.front();
      const WriteBeat& beat = write_data_.front();
      uint64_t address = burst.address + 16 * static_cast<uint64_t>(burst.done);
      for (int i = 0; i < 16; i++)
        if ((beat.strobe >> i) & 1) memory_[address + i] = static_cast<uint8_t>(beat.data[i / 4] >> (8 * (i % 4)));
      burst.done++;
      if (beat.last != (burst.done == burst.beats)) fatal("WLAST out of place at " + hex(address));
      write_data_.pop_front();
      if (burst.done == burst.beats) {
        responses_.push_back({burst.id, cycle_ + WRITE_LATENCY});
        writes_.pop_front();
      }
    }
    if (b_fire_) responses_.pop_front();
  }

  // CLOCK
  void idle_inputs() {
    top_->i_clk = 0;
    top_->i_axil_awvalid = 0;
    top_->i_axil_wvalid = 0;
    top_->i_axil_arvalid = 0;
    top_->i_axil_bready = 0;
    top_->i_axil_rready = 0;
    top_->i_axi_rvalid = 0;
    top_->i_axi_bvalid = 0;
    top_->i_llr_tvalid = 0;
    top_->i_llr_tlast = 0;
    top_->i_llr_tkeep = 0;
    top_->i_llr_tid = 0;
    for (int i = 0; i < 4; i++) top_->i_llr_tdata[i] = 0;
  }

  // Inputs change after a rising edge, and handshakes are taken from the
  // settled values just before the next one.
  void step() {
    if (top_->i_rst_n) {
      lite_drive();
      memory_drive();
    }
    top_->i_clk = 0;
    top_->eval();
    if (top_->i_rst_n) {
      lite_sample();
      memory_sample();
    }
    top_->i_clk = 1;
    top_->eval();
    cycle_++;
    if (top_->i_rst_n) {
      lite_update();
      memory_update();
    }
  }

  // HELPERS
  uint32_t peek_word(uint64_t address) const {
    uint32_t value;
    std::memcpy(&value, &memory_[address], 4);
    return value;
  }

  void poke_word(uint64_t address, uint32_t value) { std::memcpy(&memory_[address], &value, 4); }

  static std::string hex(uint64_t value) {
    char text[24];
    std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
    return text;
  }

  static std::string hex_byte(uint8_t value) {
    char text[4];
    std::snprintf(text, sizeof text, "%02x", value);
    return text;
  }

  int link_;
  int a_;
  int e_;
  int rnti_;
  int retries_;
  TailEntry tail_;
  uint64_t cycle_ = 0;
  std::unique_ptr<Vcfec_top> top_;
  std::vector<uint8_t> memory_;

  std::deque<LiteAccess> lite_;
  bool lite_busy_ = false;
  bool lite_write_access_ = false;
  bool lite_aw_done_ = false;
  bool lite_w_done_ = false;
  bool lite_ar_done_ = false;
  bool lite_b_fire_ = false;
  bool lite_r_fire_ = false;
  int lite_response_ = 0;
  uint32_t lite_r_data_ = 0;
  uint32_t lite_read_data_ = 0;

  std::deque<Burst> reads_;
  std::deque<Burst> writes_;
  std::deque<WriteBeat> write_data_;
  std::deque<Response> responses_;
  bool ar_fire_ = false;
  bool r_fire_ = false;
  bool aw_fire_ = false;
  bool w_fire_ = false;
  bool b_fire_ = false;
  Burst ar_{};
  Burst aw_{};
  WriteBeat w_{};
};

}  // namespace

int main(int argc, char** argv) {
  if (argc != 7 && argc != 10) fatal("usage: harness LINK A E RNTI RETRIES FRAMES_FILE [T FORKS S0,S1,...|-]");
  Verilated::commandArgs(argc, argv);
  int link = std::atoi(argv[1]);
  int a = std::atoi(argv[2]);
  int e = std::atoi(argv[3]);
  int rnti = static_cast<int>(std::strtol(argv[4], nullptr, 0));
  int retries = std::atoi(argv[5]);
  if (retries < 0 || retries > RETRIES_MAX) fatal("RETRIES " + std::to_string(retries) + " out of range");

  FILE* file = std::fopen(argv[6], "rb");
  if (!file) fatal(std::string("cannot open ") + argv[6]);
  std::vector<int8_t> llrs;
  int8_t buffer[4096];
  size_t count;
  while ((count = std::fread(buffer, 1, sizeof buffer, file)) > 0) llrs.insert(llrs.end(), buffer, buffer + count);
  std::fclose(file);
  if (e <= 0 || e > static_cast<int>(LLR_STRIDE) || llrs.empty() || llrs.size() % e != 0)
    fatal("frame file size " + std::to_string(llrs.size()) + " is no multiple of E");

  TailEntry tail;
  if (argc == 10) {
    tail.enabled = true;
    tail.t = std::atoi(argv[7]);
    tail.forks = std::atoi(argv[8]);
    std::string list = argv[9];
    if (list != "-") {
      size_t start = 0;
      while (start <= list.size()) {
        size_t end = list.find(',', start);
        if (end == std::string::npos) end = list.size();
        tail.s.push_back(std::atoi(list.substr(start, end - start).c_str()));
        start = end + 1;
      }
    }
    if (tail.t < 0 || tail.t > 0x7FF || tail.forks < 0 || tail.forks > 15 || tail.s.size() > TAIL_S_MAX)
      fatal("tail entry out of range");
    for (int index : tail.s)
      if (index < 0 || index > 0x3FF) fatal("tail S index " + std::to_string(index) + " out of range");
  }

  Bench bench(link, a, e, rnti, retries, tail);
  bench.reset();
  bench.setup();
  bench.run(llrs, static_cast<int>(llrs.size() / e));
  return 0;
}
