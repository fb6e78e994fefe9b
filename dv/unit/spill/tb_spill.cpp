#include <openssl/evp.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vwdw_spill.h"
#include "Vwdw_spill__Dpi.h"
#include "bits.h"
#include "svdpi.h"
#include "verilated.h"

namespace {

constexpr int kBlockBytes = 16;
constexpr int kContextWords = 36;
constexpr int kOperandBeats = 32;
constexpr int kSegs = 4;
constexpr int kLanes = 16;
constexpr int kAddresses = 256;
constexpr uint64_t kStride = 131072;
constexpr uint64_t kBase = 0x0000'0040'0006'0000ull;
constexpr uint64_t kKeyReadyLimit = 100;
constexpr uint64_t kTransferLimit = 200000;
constexpr double kRestoreRate = 12.0;

// encodings of wdw_pkg
enum Cls { C256 = 0, C384 = 1, C1024 = 2, C1536 = 3, C2048 = 4, C3072 = 5, C4096 = 6 };
enum Op { OP_MODEXP = 1, OP_RSA_PUB = 2, OP_RSA_SIGN = 3, OP_ECDSA_SIGN = 4, OP_ECDH = 6, OP_X25519 = 7,
          OP_KEY_SETUP = 8 };
enum KeyType { KT_NONE = 0, KT_MOD = 1, KT_RSA_PUB = 2, KT_RSA_CRT = 3 };
constexpr int kStatusOk = 0, kStatusDmaRead = 10, kStatusContextInvalid = 13;
constexpr int kEventSpill = 0, kEventRestore = 1, kEventRestoreFail = 2;
constexpr int kXsFwd = 0, kXsSeq = 3;
constexpr int kXfWrite = 0, kXfRead = 1;
constexpr int kXferBits = 92;

using Block = std::array<uint8_t, kBlockBytes>;
using Bytes = std::vector<uint8_t>;

std::mt19937_64 rng(20261223);
uint32_t pick(uint32_t n) { return uint32_t(rng() % n); }
bool chance(uint32_t percent) { return pick(100) < percent; }

Block random_block() {
  Block b;
  for (auto& x : b) x = uint8_t(rng());
  return b;
}

int failures = 0;
void fail(const std::string& what) {
  if (failures < 20) std::printf("error: %s\n", what.c_str());
  failures++;
}

// packed fields on ports of any width
template <typename T>
void put(T& port, int lsb, int width, uint64_t value) {
  uint64_t mask = (width == 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  port = T((uint64_t(port) & ~mask) | ((value << lsb) & mask));
}
template <std::size_t N>
void put(VlWide<N>& port, int lsb, int width, uint64_t value) {
  set_bits(port, lsb, width, value);
}
template <typename T>
uint64_t get(const T& port, int lsb, int width) {
  return (uint64_t(port) >> lsb) & (width == 64 ? ~0ull : ((1ull << width) - 1));
}
template <std::size_t N>
uint64_t get(const VlWide<N>& port, int lsb, int width) {
  return get_bits(port, lsb, width);
}

template <std::size_t N>
void put_block(VlWide<N>& port, int lsb, const Block& b) {
  for (int k = 0; k < kBlockBytes; k++) set_bits(port, lsb + 8 * k, 8, b[k]);
}
template <std::size_t N>
Block get_block(const VlWide<N>& port, int lsb) {
  Block b;
  for (int k = 0; k < kBlockBytes; k++) b[k] = uint8_t(get_bits(port, lsb + 8 * k, 8));
  return b;
}

// record layout of the interface specification

int program_vars(int op, int key_type) {
  switch (op) {
    case OP_MODEXP:
    case OP_RSA_PUB: return 64;
    case OP_RSA_SIGN: return 69;
    case OP_ECDSA_SIGN:
    case OP_ECDH: return 122;
    case OP_X25519: return 46;
    default: return key_type == KT_RSA_CRT ? 32 : 28;
  }
}
int class_segs(int cls) { return cls <= C384 ? 1 : cls <= C1536 ? 2 : 4; }
int class_slots(int cls) { return cls <= C384 ? 1 : cls == C4096 ? 3 : 2; }
int section_class(int op, int cls, int key_type) {
  bool half = op == OP_RSA_SIGN || (op == OP_KEY_SETUP && key_type == KT_RSA_CRT);
  if (!half) return cls;
  return cls == C2048 ? C1024 : cls == C3072 ? C1536 : cls == C4096 ? C2048 : cls;
}
uint8_t opcode(int op) {
  static const uint8_t codes[] = {0, 0x01, 0x02, 0x03, 0x10, 0x11, 0x12, 0x20, 0x30, 0x31};
  return codes[op];
}

struct Job {
  int job = 0;
  int queue = 0;
  int tenant = 0;
  int cls = C256;
  int op = OP_MODEXP;
  int key_type = KT_NONE;
  int flags = 0;
  bool split = false;
  int slot[2] = {0, 0};
  int seg_mask[2] = {1, 0};
  int sections() const { return split ? 2 : 1; }
  int sec_cls() const { return section_class(op, cls, key_type); }
  int segs() const { return class_segs(sec_cls()); }
  int addresses() const { return program_vars(op, key_type) * class_slots(sec_cls()); }
  int bank_words() const { return addresses() * kLanes * segs(); }
  int section_bytes() const { return 1104 + 8 * bank_words(); }
  int record_bytes() const { return sections() * section_bytes(); }
};

int lead_seg(int mask) {
  for (int s = 0; s < kSegs; s++)
    if (mask >> s & 1) return s;
  return 0;
}

// peers
struct Context {
  std::array<Block, kContextWords> words;
};
struct OperandEntry {
  std::array<Block, kOperandBeats> beats;
  int words = 0;
  bool fresh = false;
};

struct SeqModel {
  Context ctx[8];
  Context loaded[8];
  int loaded_count[8] = {};
  int loaded_gen[8] = {};
  bool save_active = false;
  int save_slot = 0, save_index = 0;
  uint64_t save_next = 0;
  uint64_t bank[kSegs][2][kLanes][kAddresses] = {};
  struct Read {
    uint64_t due;
    uint64_t data;
  };
  std::deque<Read> reads[kSegs];
  uint64_t seg_delay[kSegs] = {};
  int bad_xfer = 0;
};

struct RevModel {
  OperandEntry entry[8];
  OperandEntry loaded[8];
  int loaded_count[8] = {};
  bool read_active = false;
  int read_slot = 0, read_index = 0;
  uint64_t read_next = 0;
};

struct WriteClient {
  bool active = false;
  uint64_t addr = 0;
  int beats = 0, taken = 0;
  bool inject_err = false;
  int err_beat = -1;
  std::deque<std::pair<uint64_t, bool>> done;  // due cycle, err
  int requests = 0;
};

struct ReadClient {
  bool active = false;
  uint64_t addr = 0;
  int beats = 0, issued = 0, delivered = 0;
  int room = 128;
  uint64_t last_issue = 0;
  int err_beat = -1;
  uint64_t latency = 40;
  struct Burst {
    int first, count;
    uint64_t due;
  };
  std::deque<Burst> bursts;
  struct Beat {
    int index;
    uint64_t ready;
  };
  std::deque<Beat> buffer;
  int peak_bursts = 0;
  int requests = 0;
};

// the bench

std::unique_ptr<VerilatedContext> context;
std::unique_ptr<Vwdw_spill> top;
uint64_t cycle = 0;
SeqModel seq;
RevModel rev;
WriteClient wr;
ReadClient rd;
std::map<uint64_t, Block> host;
std::array<uint64_t, 4> entropy{};
int entropy_taken = 0;
uint64_t fourth_word_cycle = 0, key_ready_cycle = 0;
bool backpressure = true;
bool drop_clear_at_done = false;
bool drop_clear_at_spill_done = false;
int records_cfg = 8;

// monitor
struct SpillStart {
  int record;
  uint64_t iv;
};
std::deque<SpillStart> starts;
struct TagStore {
  int record;
  Block tag;
};
std::deque<TagStore> tags;

// handshake outcomes seen on the outputs
struct Done {
  bool valid = false;
  int job = 0, record = 0, value = 0;
};
// job fields of a restore's answer, taken from the record table (job_t)
struct Identity {
  int cls = -1, op = -1, queue = -1, tenant = -1, flags = -1;
};
Identity restore_identity;
Done spill_done, restore_done;
bool spill_req_taken = false, restore_req_taken = false;
std::vector<std::pair<int, int>> events;  // kind, queue

}  // namespace

void tb_spill_start(int record, long long iv) { starts.push_back({record, uint64_t(iv)}); }
void tb_tag_store(int record, const svBitVecVal* tag) {
  TagStore t;
  t.record = record;
  for (int k = 0; k < kBlockBytes; k++) t.tag[k] = uint8_t(tag[k / 4] >> (8 * (k % 4)));
  tags.push_back(t);
}

namespace {

void set_cfg() {
  top->i_spill_cfg = {};
  put(top->i_spill_cfg, 25, 64, kBase);
  put(top->i_spill_cfg, 24, 1, 1);
  put(top->i_spill_cfg, 20, 4, 1);
  put(top->i_spill_cfg, 16, 4, records_cfg);
  put(top->i_spill_cfg, 0, 16, 0x00ab);
}

// inputs that the models drive before the clock edge, from the state they hold
void drive_models() {
  // context save port
  top->i_save_ready = !seq.save_active && (!backpressure || chance(70));
  bool word_ready = seq.save_active && cycle >= seq.save_next;
  top->i_saved_valid = word_ready;
  top->i_saved_slot = seq.save_slot;
  top->i_saved_last = word_ready && seq.save_index == kContextWords - 1;
  if (word_ready) put_block(top->i_saved_word, 0, seq.ctx[seq.save_slot].words[seq.save_index]);
  top->i_load_ready = !backpressure || chance(60);

  // spill transfer client and segment responses
  top->i_xfer_ready = 0;
  for (int s = 0; s < kSegs; s++)
    if (!backpressure || chance(75)) top->i_xfer_ready |= 1 << s;
  top->i_xfer_rsp_valid = 0;
  for (int s = 0; s < kSegs; s++) {
    int lsb = 66 * s;
    if (!seq.reads[s].empty() && seq.reads[s].front().due <= cycle) {
      top->i_xfer_rsp_valid |= 1 << s;
      put(top->i_xfer_rsp, lsb, 2, kXsSeq);
      put(top->i_xfer_rsp, lsb + 2, 64, seq.reads[s].front().data);
    } else if (chance(20)) {
      top->i_xfer_rsp_valid |= 1 << s;
      put(top->i_xfer_rsp, lsb, 2, kXsFwd);
      put(top->i_xfer_rsp, lsb + 2, 64, rng());
    }
  }

  // operand entry port
  top->i_ob_read_ready = !rev.read_active;
  bool beat_ready = rev.read_active && cycle >= rev.read_next;
  top->i_ob_beat_valid = beat_ready;
  top->i_ob_beat_slot = rev.read_slot;
  top->i_ob_beat_index = rev.read_index;
  if (beat_ready) {
    const OperandEntry& e = rev.entry[rev.read_slot];
    put_block(top->i_ob_beat_data, 0, e.beats[rev.read_index]);
    top->i_ob_beat_words = e.words;
    top->i_ob_beat_fresh = e.fresh;
  }
  top->i_ob_load_ready = !backpressure || chance(70);

  // WR_SPILL
  top->i_wr_req_ready = !wr.active && (!backpressure || chance(50));
  top->i_wr_ready = wr.active && (!backpressure || chance(80));
  top->i_wr_done = 0;
  top->i_wr_err = 0;
  if (!wr.done.empty() && wr.done.front().first <= cycle) {
    top->i_wr_done = 1;
    top->i_wr_err = wr.done.front().second;
  }

  // RD_RESTORE
  top->i_rd_req_ready = !rd.active;
  bool rd_beat = !rd.buffer.empty() && rd.buffer.front().ready <= cycle;
  top->i_rd_valid = rd_beat;
  if (rd_beat) {
    int index = rd.buffer.front().index;
    bool err = rd.err_beat >= 0 && index >= rd.err_beat;
    Block data{};
    if (!err) data = host[rd.addr + uint64_t(index) * kBlockBytes];
    top->i_rd_data = {};
    put_block(top->i_rd_data, 2, data);
    put(top->i_rd_data, 1, 1, index == rd.beats - 1);
    put(top->i_rd_data, 0, 1, err);
  }
}

// outputs sampled before the edge, model state moved after it
void sample_and_step() {
  // entropy
  bool ent_fire = top->i_ent_valid && top->o_ent_ready;
  if (ent_fire && !top->o_ent_owned) fail("entropy word taken while the port is not owned");

  bool save_fire = top->o_save_valid && top->i_save_ready;
  bool saved_fire = top->i_saved_valid && top->o_saved_ready;
  bool load_fire = top->o_load_valid && top->i_load_ready;
  int xfer_fire = top->o_xfer_valid & top->i_xfer_ready;
  bool ob_read_fire = top->o_ob_read_valid && top->i_ob_read_ready;
  bool beat_fire = top->i_ob_beat_valid && top->o_ob_beat_ready;
  bool ob_load_fire = top->o_ob_load_valid && top->i_ob_load_ready;
  bool wr_req_fire = top->o_wr_req_valid && top->i_wr_req_ready;
  bool wr_fire = top->o_wr_valid && top->i_wr_ready;
  bool rd_req_fire = top->o_rd_req_valid && top->i_rd_req_ready;
  bool rd_fire = top->i_rd_valid && top->o_rd_ready;

  spill_req_taken = top->i_spill_req_valid && top->o_spill_req_ready;
  restore_req_taken = top->i_restore_req_valid && top->o_restore_req_ready;
  if (ent_fire) {
    entropy_taken++;
    if (entropy_taken == 4) fourth_word_cycle = cycle;
  }

  if (save_fire) {
    if (seq.save_active) fail("save request during a save");
    seq.save_active = true;
    seq.save_slot = top->o_save_slot;
    seq.save_index = 0;
    seq.save_next = cycle + 2;
  }
  if (saved_fire) {
    seq.save_index++;
    seq.save_next = cycle + (seq.save_index < 4 ? 1 : 4);
    if (seq.save_index == kContextWords) seq.save_active = false;
  }
  if (load_fire) {
    int slot = top->o_load_slot;
    int n = seq.loaded_count[slot];
    if (n == 0) seq.loaded_gen[slot] = top->o_load_gen;
    if (int(top->o_load_gen) != seq.loaded_gen[slot]) fail("load generation changed within a context");
    if (n < kContextWords) seq.loaded[slot].words[n] = get_block(top->o_load_word, 0);
    seq.loaded_count[slot]++;
  }
  // one port per segment bus, each naming its own segment
  for (int port = 0; port < kSegs; port++) {
    if (!(xfer_fire >> port & 1)) continue;
    const auto& x = top->o_xfer;
    int lsb = kXferBits * port;
    int op = int(get(x, lsb + 90, 2)), seg = int(get(x, lsb + 88, 2)), mask = int(get(x, lsb + 84, 4));
    int bank = int(get(x, lsb + 83, 1)), lane = int(get(x, lsb + 79, 4)), addr = int(get(x, lsb + 68, 11));
    int half = int(get(x, lsb + 66, 2)), src = int(get(x, lsb, 2));
    uint64_t data = get(x, lsb + 2, 64);
    if (src != kXsSeq || half != 3 || seg != port || mask != (1 << seg) || addr >= kAddresses) seq.bad_xfer++;
    if (op == kXfRead) {
      uint64_t due = cycle + 5 + seq.seg_delay[seg];
      if (!seq.reads[seg].empty() && seq.reads[seg].back().due >= due) due = seq.reads[seg].back().due + 1;
      seq.reads[seg].push_back({due, seq.bank[seg][bank][lane][addr]});
    } else if (op == kXfWrite) {
      seq.bank[seg][bank][lane][addr] = data;
    } else {
      seq.bad_xfer++;
    }
  }
  for (int s = 0; s < kSegs; s++)
    if ((top->i_xfer_rsp_valid >> s & 1) && get(top->i_xfer_rsp, 66 * s, 2) == kXsSeq) seq.reads[s].pop_front();

  if (ob_read_fire) {
    rev.read_active = true;
    rev.read_slot = top->o_ob_read_slot;
    rev.read_index = 0;
    rev.read_next = cycle + 3;
  }
  if (beat_fire) {
    rev.read_index++;
    rev.read_next = cycle + 1;
    if (rev.read_index == kOperandBeats) rev.read_active = false;
  }
  if (ob_load_fire) {
    int slot = top->o_ob_load_slot, index = top->o_ob_load_index;
    if (index != rev.loaded_count[slot]) fail("operand load beats out of order");
    rev.loaded[slot].beats[index] = get_block(top->o_ob_load_data, 0);
    if (index == kOperandBeats - 1) {
      rev.loaded[slot].words = top->o_ob_load_words;
      rev.loaded[slot].fresh = top->o_ob_load_fresh;
    }
    rev.loaded_count[slot]++;
  }

  if (wr_req_fire) {
    wr.active = true;
    wr.addr = get(top->o_wr_req, 13, 64);
    wr.beats = int(get(top->o_wr_req, 0, 13));
    wr.taken = 0;
    wr.requests++;
  }
  if (wr_fire) {
    host[wr.addr + uint64_t(wr.taken) * kBlockBytes] = get_block(top->o_wr_data, 1);
    bool last = get(top->o_wr_data, 0, 1);
    wr.taken++;
    if (last != (wr.taken == wr.beats)) fail("spill write last flag on the wrong beat");
    if (wr.taken == wr.beats) {
      wr.active = false;
      wr.done.push_back({cycle + 20 + pick(60), wr.inject_err});
    }
  }
  if (top->i_wr_done) wr.done.pop_front();

  if (rd_req_fire) {
    rd.active = true;
    rd.addr = get(top->o_rd_req, 13, 64);
    rd.beats = int(get(top->o_rd_req, 0, 13));
    rd.issued = rd.delivered = 0;
    rd.room = 128;
    rd.last_issue = cycle + 2;
    rd.requests++;
  }
  if (rd_fire) {
    rd.buffer.pop_front();
    rd.delivered++;
    rd.room++;
    if (rd.delivered == rd.beats) rd.active = false;
  }
  // eight bursts of at most 16 beats, each with room reserved, one AR every second cycle
  if (rd.active && rd.issued < rd.beats && int(rd.bursts.size()) < 8 && cycle >= rd.last_issue + 2) {
    int count = std::min(16, rd.beats - rd.issued);
    if (rd.room >= count) {
      rd.bursts.push_back({rd.issued, count, cycle + rd.latency});
      rd.issued += count;
      rd.room -= count;
      rd.last_issue = cycle;
      rd.peak_bursts = std::max(rd.peak_bursts, int(rd.bursts.size()));
    }
  }
  // R moves one beat a cycle, which reaches the client four cycles later
  if (!rd.bursts.empty() && rd.bursts.front().due <= cycle) {
    auto& burst = rd.bursts.front();
    rd.buffer.push_back({burst.first, cycle + 4});
    burst.first++;
    burst.due = cycle + 1;
    if (--burst.count == 0) rd.bursts.pop_front();
  }

  if (top->o_spill_done_valid) {
    spill_done.valid = true;
    spill_done.job = int(get(top->o_spill_done, 4, 4));
    spill_done.record = int(get(top->o_spill_done, 1, 3));
    spill_done.value = int(get(top->o_spill_done, 0, 1));
  }
  if (top->o_restore_done_valid) {
    restore_done.valid = true;
    restore_done.job = int(get(top->o_restore_done, 11, 4));
    restore_done.record = int(get(top->o_restore_done, 8, 3));
    restore_done.value = int(get(top->o_restore_done, 0, 8));
    restore_identity.cls = int(get(top->o_restore_job, 194, 3));
    restore_identity.op = int(get(top->o_restore_job, 190, 4));
    restore_identity.queue = int(get(top->o_restore_job, 184, 6));
    restore_identity.tenant = int(get(top->o_restore_job, 176, 8));
    restore_identity.flags = int(get(top->o_restore_job, 152, 8));
  }
  if (top->o_event_valid) events.push_back({int(get(top->o_event, 6, 2)), int(get(top->o_event, 0, 6))});
  if (key_ready_cycle == 0 && get(top->o_spill_status, 10, 1)) key_ready_cycle = cycle;
}

void tick() {
  drive_models();
  top->i_clk = 0;
  top->eval();
  sample_and_step();
  top->i_clk = 1;
  top->eval();
  context->timeInc(1);
  cycle++;
  // a clear held until the done leaves exactly the cycle of the set
  if ((drop_clear_at_done && top->o_restore_done_valid) || (drop_clear_at_spill_done && top->o_spill_done_valid)) {
    top->i_status_clear = 0;
    drop_clear_at_done = drop_clear_at_spill_done = false;
  }
}

void clear_inputs() {
  top->i_status_clear = 0;
  top->i_spill_req_valid = 0;
  top->i_restore_req_valid = 0;
  top->i_ent_valid = 0;
  top->i_scrubbing = 0;
}

void reset_models() {
  seq.save_active = false;
  for (auto& q : seq.reads) q.clear();
  rev.read_active = false;
  wr = WriteClient{};
  uint64_t latency = rd.latency;
  rd = ReadClient{};
  rd.latency = latency;
  starts.clear();
  tags.clear();
  events.clear();
  spill_done = Done{};
  restore_done = Done{};
  entropy_taken = 0;
  fourth_word_cycle = key_ready_cycle = 0;
}

int status() { return int(get(top->o_spill_status, 0, 11)); }
bool key_ready() { return status() >> 10 & 1; }
bool write_error() { return status() >> 9 & 1; }
bool integrity() { return status() >> 8 & 1; }
int in_use() { return status() & 0xff; }

// reset, scrub and key draw
void reset_and_draw(int scrub_cycles = 20) {
  clear_inputs();
  set_cfg();
  top->i_rst_n = 0;
  for (int i = 0; i < 3; i++) tick();
  reset_models();
  top->i_rst_n = 1;
  top->i_ent_valid = 1;
  top->i_spill_req_valid = 1;
  top->i_restore_req_valid = 1;
  top->i_clk = 0;
  top->eval();
  if (top->o_ent_ready) fail("entropy ready in the first cycle after reset");
  if (!top->o_ent_owned) fail("entropy port not owned after reset");
  if (top->o_spill_req_ready || top->o_restore_req_ready) fail("request taken before the key");
  if (status() != 0) fail("status not cleared by reset");
  top->i_spill_req_valid = 0;
  top->i_restore_req_valid = 0;
  top->i_scrubbing = 1;
  for (int i = 0; i < scrub_cycles; i++) {
    top->i_ent_valid = 1;
    tick();
    if (entropy_taken) fail("entropy word taken during the scrub");
  }
  top->i_scrubbing = 0;
  for (auto& w : entropy) w = rng();
  while (entropy_taken < 4) {
    top->i_ent_valid = chance(70);
    top->i_ent_data = entropy[entropy_taken];
    tick();
    if (cycle > 1000000) break;
  }
  top->i_ent_valid = 0;
  if (top->o_ent_owned) fail("entropy port still owned after the fourth word");
  for (int i = 0; i < 200 && !key_ready_cycle; i++) tick();
  if (!key_ready_cycle)
    fail("KEY_READY did not rise after the fourth word");
  else if (key_ready_cycle - fourth_word_cycle > kKeyReadyLimit)
    fail("KEY_READY " + std::to_string(key_ready_cycle - fourth_word_cycle) + " cycles after the fourth word");
}

std::array<uint8_t, 32> spill_key() {
  std::array<uint8_t, 32> key;
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 8; j++) key[8 * i + j] = uint8_t(entropy[i] >> (56 - 8 * j));
  return key;
}

// contents of a job's slots in the models
void fill_job(const Job& job) {
  if (backpressure)
    for (int s = 0; s < kSegs; s++) seq.seg_delay[s] = pick(4);
  for (int s = 0; s < job.sections(); s++) {
    int slot = job.slot[s];
    for (auto& w : seq.ctx[slot].words) w = random_block();
    OperandEntry& e = rev.entry[slot];
    e.words = 4 * int(pick(33));
    e.fresh = chance(50);
    for (int k = 0; k < kOperandBeats; k++) e.beats[k] = k < e.words / 4 ? random_block() : Block{};
    int lead = lead_seg(job.seg_mask[s]);
    for (int k = 0; k < job.segs(); k++)
      for (int n = 0; n < kLanes; n++)
        for (int a = 0; a < job.addresses(); a++) seq.bank[lead + k][slot & 1][n][a] = rng();
  }
}

// the plaintext the record must hold
Bytes expected_plaintext(const Job& job) {
  Bytes p;
  for (int s = 0; s < job.sections(); s++) {
    int slot = job.slot[s];
    for (auto& w : seq.ctx[slot].words) p.insert(p.end(), w.begin(), w.end());
    const OperandEntry& e = rev.entry[slot];
    for (auto& b : e.beats) p.insert(p.end(), b.begin(), b.end());
    Block st{};
    st[0] = uint8_t(e.words);
    st[1] = uint8_t((e.words >> 8) | (e.fresh << 1));
    p.insert(p.end(), st.begin(), st.end());
    int lead = lead_seg(job.seg_mask[s]);
    for (int a = 0; a < job.addresses(); a++)
      for (int n = 0; n < kLanes; n++)
        for (int k = 0; k < job.segs(); k++) {
          uint64_t w = seq.bank[lead + k][slot & 1][n][a];
          for (int b = 0; b < 8; b++) p.push_back(uint8_t(w >> (8 * b)));
        }
  }
  return p;
}

Block identity(const Job& job, int record) {
  Block id{};
  id[0] = uint8_t(record);
  id[1] = uint8_t(job.queue);
  id[2] = uint8_t(job.tenant);
  id[3] = uint8_t(job.cls);
  id[4] = opcode(job.op);
  id[5] = uint8_t(job.flags);
  return id;
}

Bytes record_bytes(int record, int bytes) {
  Bytes c;
  for (int i = 0; i < bytes; i += kBlockBytes) {
    const Block& b = host[kBase + uint64_t(record) * kStride + uint64_t(i)];
    c.insert(c.end(), b.begin(), b.end());
  }
  return c;
}

void put_record(int record, const Bytes& c) {
  for (size_t i = 0; i < c.size(); i += kBlockBytes) {
    Block b;
    std::memcpy(b.data(), &c[i], kBlockBytes);
    host[kBase + uint64_t(record) * kStride + i] = b;
  }
}

bool gcm_open(const std::array<uint8_t, 32>& key, uint64_t counter, const Block& aad, const Bytes& cipher,
              Bytes& plain, const Block& tag) {
  uint8_t iv[12] = {};
  for (int i = 0; i < 8; i++) iv[4 + i] = uint8_t(counter >> (56 - 8 * i));
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  plain.assign(cipher.size(), 0);
  int len = 0;
  uint8_t last[kBlockBytes];
  bool ok = ctx && EVP_DecryptInit_ex(ctx, EVP_aes_256_gcm(), nullptr, nullptr, nullptr) == 1 &&
            EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr) == 1 &&
            EVP_DecryptInit_ex(ctx, nullptr, nullptr, key.data(), iv) == 1 &&
            EVP_DecryptUpdate(ctx, nullptr, &len, aad.data(), kBlockBytes) == 1 &&
            EVP_DecryptUpdate(ctx, plain.data(), &len, cipher.data(), int(cipher.size())) == 1 &&
            EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_TAG, kBlockBytes, const_cast<uint8_t*>(tag.data())) == 1 &&
            EVP_DecryptFinal_ex(ctx, last, &len) == 1;
  EVP_CIPHER_CTX_free(ctx);
  return ok;
}

// scheduler requests

void drive_spill_req(const Job& job, int record) {
  auto& r = top->i_spill_req;
  r = 0;
  put(r, 51, 4, job.job);
  put(r, 48, 3, record);
  put(r, 47, 1, job.split);
  for (int s = 0; s < 2; s++) {
    put(r, 33 + 7 * s, 4, job.seg_mask[s]);
    put(r, 37 + 7 * s, 3, job.slot[s]);
  }
  put(r, 27, 6, job.queue);
  put(r, 19, 8, job.tenant);
  put(r, 16, 3, job.cls);
  put(r, 12, 4, job.op);
  put(r, 8, 4, job.key_type);
  put(r, 0, 8, job.flags);
}

void drive_restore_req(const Job& job, int record, const int gen[2]) {
  auto& r = top->i_restore_req;
  r = 0;
  put(r, 25, 4, job.job);
  put(r, 22, 3, record);
  for (int s = 0; s < 2; s++) {
    put(r, 8 + 7 * s, 4, job.seg_mask[s]);
    put(r, 12 + 7 * s, 3, job.slot[s]);
    put(r, 4 * s, 4, gen[s]);
  }
}

struct SpillResult {
  bool done = false;
  bool ok = false;
  uint64_t iv = 0;
  uint64_t cycles = 0;
};

// hands the request over, then runs until the done or the limit
SpillResult spill(const Job& job, int record, uint64_t stop_after = 0) {
  SpillResult result;
  spill_done = Done{};
  drive_spill_req(job, record);
  top->i_spill_req_valid = 1;
  uint64_t begin = cycle;
  while (true) {
    tick();
    if (spill_req_taken) break;
    if (cycle - begin > 1000) {
      fail("spill request not taken");
      top->i_spill_req_valid = 0;
      return result;
    }
  }
  top->i_spill_req_valid = 0;
  while (!spill_done.valid && cycle - begin < kTransferLimit) {
    if (stop_after && cycle - begin >= stop_after) return result;
    tick();
  }
  result.cycles = cycle - begin;
  result.done = spill_done.valid;
  result.ok = spill_done.valid && spill_done.value;
  if (!result.done) fail("spill did not end");
  if (result.ok && write_error()) fail("WRITE_ERROR set by a spill that ended ok");
  if (spill_done.job != job.job || spill_done.record != record) fail("spill done for another job or record");
  if (starts.empty()) {
    fail("no monitor event at the spill start");
  } else {
    result.iv = starts.back().iv;
    if (starts.back().record != record) fail("monitor spill start of another record");
  }
  return result;
}

struct RestoreResult {
  bool done = false;
  int status = -1;
  uint64_t cycles = 0;
};

RestoreResult restore(const Job& job, int record, const int gen[2], uint64_t stop_after = 0) {
  RestoreResult result;
  restore_done = Done{};
  for (int s = 0; s < job.sections(); s++) {
    seq.loaded_count[job.slot[s]] = 0;
    rev.loaded_count[job.slot[s]] = 0;
  }
  drive_restore_req(job, record, gen);
  top->i_restore_req_valid = 1;
  uint64_t begin = cycle;
  while (true) {
    tick();
    if (restore_req_taken) break;
    if (cycle - begin > 1000) {
      fail("restore request not taken");
      top->i_restore_req_valid = 0;
      return result;
    }
  }
  top->i_restore_req_valid = 0;
  while (!restore_done.valid && cycle - begin < kTransferLimit) {
    if (stop_after && cycle - begin >= stop_after) return result;
    tick();
  }
  result.cycles = cycle - begin;
  result.done = restore_done.valid;
  result.status = restore_done.value;
  if (!result.done) fail("restore did not end");
  if (restore_done.job != job.job || restore_done.record != record) fail("restore done for another job or record");
  // the sequencer takes the job's identity from this answer, never from the record's plaintext
  const Identity& got = restore_identity;
  if (got.cls != job.sec_cls() || got.op != job.op || got.queue != job.queue || got.tenant != job.tenant ||
      got.flags != job.flags)
    fail("restore answer names class " + std::to_string(got.cls) + ", operation " + std::to_string(got.op) +
         ", queue " + std::to_string(got.queue) + ", tenant " + std::to_string(got.tenant) + ", flags " +
         std::to_string(got.flags) + ", not those of the record table");
  return result;
}

// the record decrypts to the models' plaintext under the drawn key, with the monitor's tag
bool check_record(const Job& job, int record, uint64_t iv, const std::string& name) {
  int bytes = job.record_bytes();
  if (wr.requests == 0) fail(name + ": no spill write request");
  Bytes cipher = record_bytes(record, bytes);
  Bytes plain;
  if (tags.empty()) {
    fail(name + ": no tag stored");
    return false;
  }
  Block tag = tags.back().tag;
  if (tags.back().record != record) fail(name + ": tag stored for another record");
  if (!gcm_open(spill_key(), iv, identity(job, record), cipher, plain, tag)) {
    fail(name + ": record does not authenticate with OpenSSL under the monitor's tag");
    return false;
  }
  if (plain != expected_plaintext(job)) {
    fail(name + ": decrypted record differs from the saved state");
    return false;
  }
  return true;
}

// the new slots hold exactly what the old ones held
void check_restored(const Job& to, const Bytes& expected, const std::string& name) {
  for (int s = 0; s < to.sections(); s++) {
    int slot = to.slot[s];
    if (seq.loaded_count[slot] != kContextWords) fail(name + ": context words loaded " + std::to_string(seq.loaded_count[slot]));
    if (rev.loaded_count[slot] != kOperandBeats) fail(name + ": operand beats loaded " + std::to_string(rev.loaded_count[slot]));
  }
  for (int s = 0; s < to.sections(); s++) {
    seq.ctx[to.slot[s]] = seq.loaded[to.slot[s]];
    rev.entry[to.slot[s]] = rev.loaded[to.slot[s]];
  }
  if (expected_plaintext(to) != expected) fail(name + ": restored state differs from the spilled state");
}

void clear_slots(const Job& job) {
  for (int s = 0; s < job.sections(); s++) {
    int slot = job.slot[s];
    seq.loaded[slot] = Context{};
    rev.loaded[slot] = OperandEntry{};
    int lead = lead_seg(job.seg_mask[s]);
    for (int k = 0; k < job.segs(); k++)
      for (int n = 0; n < kLanes; n++)
        for (int a = 0; a < kAddresses; a++) seq.bank[lead + k][slot & 1][n][a] = 0;
  }
}

int record_free() { return top->o_record_free; }

bool expect_event(int kind, int queue, const std::string& name) {
  for (int i = 0; i < 4; i++) tick();
  bool found = false;
  for (auto& e : events)
    if (e.first == kind && e.second == queue) found = true;
  if (!found || events.size() != 1) fail(name + ": expected one event of kind " + std::to_string(kind));
  events.clear();
  return found;
}

Job make_job(int job_id, int cls, int op, int key_type, int queue) {
  Job j;
  j.job = job_id;
  j.cls = cls;
  j.op = op;
  j.key_type = key_type;
  j.queue = queue;
  j.tenant = int(pick(200));
  j.flags = int(pick(4));
  j.split = (op == OP_RSA_SIGN || (op == OP_KEY_SETUP && key_type == KT_RSA_CRT)) && cls != C4096;
  return j;
}

// places the job's sections at a bank and segment pair
Job placed(Job j, int bank, int pair) {
  int segs = j.segs();
  if (j.split) {
    j.slot[0] = bank;
    j.slot[1] = 4 + bank;
    j.seg_mask[0] = 0x3;
    j.seg_mask[1] = 0xc;
  } else if (segs == 4) {
    j.slot[0] = bank;
    j.seg_mask[0] = 0xf;
  } else if (segs == 2) {
    j.slot[0] = 4 * pair + bank;
    j.seg_mask[0] = 0x3 << (2 * pair);
  } else {
    j.slot[0] = 2 * pair + bank;
    j.seg_mask[0] = 1 << pair;
  }
  return j;
}

int expected_size(int cls, int op, int key_type) {
  Job j = make_job(0, cls, op, key_type, 0);
  return j.record_bytes();
}

// one job spilled and restored into other slots
bool round_trip(const Job& job, int record, const Job& target, const std::string& name, RestoreResult* timing = nullptr,
                SpillResult* spill_timing = nullptr) {
  fill_job(job);
  Bytes expected = expected_plaintext(job);
  SpillResult s = spill(job, record);
  if (spill_timing) *spill_timing = s;
  if (!s.ok) {
    fail(name + ": spill not ok");
    return false;
  }
  expect_event(kEventSpill, job.queue, name);
  if (!(in_use() >> record & 1) || (record_free() >> record & 1)) fail(name + ": held record not in use");
  if (!check_record(job, record, s.iv, name)) return false;
  clear_slots(job);
  clear_slots(target);
  int gen[2] = {int(pick(16)), int(pick(16))};
  RestoreResult r = restore(target, record, gen);
  if (timing) *timing = r;
  if (r.status != kStatusOk) {
    fail(name + ": restore status " + std::to_string(r.status));
    return false;
  }
  expect_event(kEventRestore, job.queue, name);
  for (int sct = 0; sct < target.sections(); sct++)
    if (seq.loaded_gen[target.slot[sct]] != gen[sct]) fail(name + ": context loaded with another generation");
  if (in_use() >> record & 1) fail(name + ": record still in use after its restore");
  check_restored(target, expected, name);
  return true;
}


// restore rate at a memory latency of 100 cycles, models never stalled; the spill and the
// other shapes are reported beside it
bool restore_rate() {
  backpressure = false;
  rd.latency = 100;
  struct Shape {
    const char* name;
    int job, cls, op, record;
  };
  const Shape shapes[] = {{"c2048 modexp", 9, C2048, OP_MODEXP, 0},
                          {"c1024 modexp", 10, C1024, OP_MODEXP, 1},
                          {"c256 ecdh", 11, C256, OP_ECDH, 2}};
  double rate = 0;
  for (const Shape& shape : shapes) {
    Job job = placed(make_job(shape.job, shape.cls, shape.op, KT_NONE, 2), 0, 0);
    Job target = placed(job, 1, job.segs() == 4 ? 0 : 1);
    RestoreResult timing;
    SpillResult spill_timing;
    round_trip(job, shape.record, target, std::string(shape.name) + " rate", &timing, &spill_timing);
    double bytes = job.record_bytes();
    std::printf("%s, %d bytes at latency 100: restore %llu cycles, %.2f bytes per cycle, spill %llu cycles, "
                "%.2f bytes per cycle\n",
                shape.name, job.record_bytes(), (unsigned long long)timing.cycles, bytes / double(timing.cycles),
                (unsigned long long)spill_timing.cycles, bytes / double(spill_timing.cycles));
    if (shape.cls == C2048) rate = bytes / double(timing.cycles);
  }
  std::printf("%d restore bursts in flight at the peak\n", rd.peak_bursts);
  backpressure = true;
  rd.latency = 40;
  if (rate < kRestoreRate) fail("restore rate below 12 bytes per cycle");
  return rate >= kRestoreRate;
}

}  // namespace

int main(int argc, char** argv) {
  context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  top = std::make_unique<Vwdw_spill>(context.get());
  const char* seed = context->commandArgsPlusMatch("seed=");
  if (seed && *seed) rng.seed(std::strtoull(seed + 6, nullptr, 10));
  const char* chosen = context->commandArgsPlusMatch("case=");
  std::string only = chosen && *chosen ? std::string(chosen).substr(6) : "";

  reset_and_draw();
  if (only == "rate") {
    restore_rate();
    std::printf("%s unit/spill_rate\n", failures ? "FAIL" : "PASS");
    return failures ? 1 : 0;
  }
  std::printf("key ready %llu cycles after the fourth entropy word\n",
              (unsigned long long)(key_ready_cycle - fourth_word_cycle));

  // record sizes of the interface specification
  struct Size {
    int cls, op, key_type, bytes;
  };
  const Size sizes[] = {{C256, OP_MODEXP, KT_NONE, 9296},        {C1024, OP_MODEXP, KT_NONE, 33872},
                        {C2048, OP_MODEXP, KT_NONE, 66640},      {C4096, OP_MODEXP, KT_NONE, 99408},
                        {C2048, OP_RSA_SIGN, KT_RSA_CRT, 72864}, {C4096, OP_RSA_SIGN, KT_RSA_CRT, 71760},
                        {C256, OP_ECDH, KT_NONE, 16720},         {C256, OP_X25519, KT_NONE, 6992},
                        {C2048, OP_KEY_SETUP, KT_MOD, 29776},    {C3072, OP_KEY_SETUP, KT_RSA_CRT, 34976},
                        {C4096, OP_KEY_SETUP, KT_RSA_CRT, 33872}};
  for (auto& s : sizes)
    if (expected_size(s.cls, s.op, s.key_type) != s.bytes) fail("record size table of the testbench");

  // records below RECORDS only
  records_cfg = 3;
  set_cfg();
  tick();
  if (record_free() != 0x07) fail("o_record_free with RECORDS 3");
  records_cfg = 8;
  set_cfg();
  tick();
  if (record_free() != 0xff) fail("o_record_free with RECORDS 8");

  // one-, two- and four-segment sections and split jobs, moved to other slots
  struct Case {
    const char* name;
    int cls, op, key_type, bank, pair, to_bank, to_pair, record;
  };
  const Case cases[] = {
      {"p256_ecdh", C256, OP_ECDH, KT_NONE, 0, 1, 1, 3, 0},
      {"x25519", C256, OP_X25519, KT_NONE, 1, 0, 1, 2, 1},
      {"c384_modexp", C384, OP_MODEXP, KT_NONE, 0, 2, 0, 0, 2},
      {"c1024_modexp", C1024, OP_MODEXP, KT_NONE, 1, 0, 0, 1, 3},
      {"c1536_keysetup", C1536, OP_KEY_SETUP, KT_MOD, 0, 1, 1, 0, 4},
      {"c2048_rsa_sign", C2048, OP_RSA_SIGN, KT_RSA_CRT, 0, 0, 1, 0, 5},
      {"c3072_keysetup_crt", C3072, OP_KEY_SETUP, KT_RSA_CRT, 1, 0, 0, 0, 6},
      {"c2048_modexp", C2048, OP_MODEXP, KT_NONE, 1, 0, 0, 0, 7},
      {"c4096_rsa_sign", C4096, OP_RSA_SIGN, KT_RSA_CRT, 0, 0, 1, 0, 0},
      {"c4096_modexp", C4096, OP_MODEXP, KT_NONE, 1, 0, 0, 0, 1},
  };
  int job_id = 0;
  for (auto& c : cases) {
    Job from = placed(make_job(job_id++ % 16, c.cls, c.op, c.key_type, int(pick(64))), c.bank, c.pair);
    Job to = placed(from, c.to_bank, c.to_pair);
    int before = failures;
    round_trip(from, c.record, to, c.name);
    std::printf("%s %s: %d bytes\n", failures == before ? "ok" : "FAILED", c.name, from.record_bytes());
  }

  // a flipped ciphertext bit
  {
    Job job = placed(make_job(1, C1024, OP_MODEXP, KT_NONE, 9), 0, 0);
    fill_job(job);
    SpillResult s = spill(job, 2);
    expect_event(kEventSpill, 9, "flip");
    Bytes c = record_bytes(2, job.record_bytes());
    c[pick(uint32_t(c.size()))] ^= uint8_t(1 << pick(8));
    put_record(2, c);
    int gen[2] = {3, 0};
    RestoreResult r = restore(placed(job, 1, 1), 2, gen);
    if (r.status != kStatusContextInvalid || !integrity()) fail("flipped bit: not CONTEXT_INVALID with INTEGRITY");
    expect_event(kEventRestoreFail, 9, "flip");
    if (in_use() >> 2 & 1) fail("flipped bit: record not freed");
    std::printf("ok flipped bit: status %d, INTEGRITY %d, IV %llu\n", r.status, integrity(), (unsigned long long)s.iv);
  }

  // W1C, and a set in the same cycle as the clear wins
  {
    top->i_status_clear = 2;
    tick();
    top->i_status_clear = 0;
    tick();
    if (integrity()) fail("INTEGRITY not cleared by a written 1");
    Job job = placed(make_job(2, C256, OP_X25519, KT_NONE, 4), 0, 0);
    fill_job(job);
    spill(job, 0);
    expect_event(kEventSpill, 4, "set wins");
    Bytes c = record_bytes(0, job.record_bytes());
    c[5] ^= 1;
    put_record(0, c);
    int gen[2] = {1, 0};
    top->i_status_clear = 2;
    drop_clear_at_done = true;
    restore(job, 0, gen);
    if (!integrity()) fail("INTEGRITY set and cleared in one cycle reads 0");
    tick();
    if (!integrity()) fail("INTEGRITY lost after a set that met a clear");
    top->i_status_clear = 1;
    tick();
    top->i_status_clear = 0;
    tick();
    if (!integrity()) fail("clearing WRITE_ERROR cleared INTEGRITY");
    top->i_status_clear = 2;
    tick();
    top->i_status_clear = 0;
    tick();
    if (integrity()) fail("INTEGRITY not cleared");
    events.clear();
    std::printf("ok status bits\n");
  }

  // a record replayed from an earlier spill of the same record, and two records swapped
  {
    Job job = placed(make_job(3, C256, OP_ECDH, KT_NONE, 17), 1, 2);
    fill_job(job);
    spill(job, 4);
    Bytes old_record = record_bytes(4, job.record_bytes());
    int gen[2] = {2, 0};
    if (restore(job, 4, gen).status != kStatusOk) fail("replay: first restore");
    spill(job, 4);
    put_record(4, old_record);
    RestoreResult r = restore(job, 4, gen);
    if (r.status != kStatusContextInvalid) fail("replayed record not CONTEXT_INVALID");
    top->i_status_clear = 2;
    tick();
    top->i_status_clear = 0;

    Job other = placed(make_job(4, C256, OP_ECDH, KT_NONE, 17), 0, 3);
    fill_job(job);
    fill_job(other);
    spill(job, 5);
    spill(other, 6);
    Bytes a = record_bytes(5, job.record_bytes()), b = record_bytes(6, other.record_bytes());
    put_record(5, b);
    put_record(6, a);
    RestoreResult r5 = restore(job, 5, gen);
    RestoreResult r6 = restore(other, 6, gen);
    if (r5.status != kStatusContextInvalid || r6.status != kStatusContextInvalid || !integrity())
      fail("swapped records not CONTEXT_INVALID");
    top->i_status_clear = 2;
    tick();
    top->i_status_clear = 0;
    events.clear();
    std::printf("ok replay %d, swap %d %d\n", r.status, r5.status, r6.status);
  }

  // a read error
  {
    Job job = placed(make_job(5, C1024, OP_MODEXP, KT_NONE, 33), 0, 1);
    fill_job(job);
    spill(job, 1);
    expect_event(kEventSpill, 33, "read error");
    rd.err_beat = int(pick(uint32_t(job.record_bytes() / kBlockBytes)));
    int gen[2] = {5, 0};
    RestoreResult r = restore(job, 1, gen);
    rd.err_beat = -1;
    if (r.status != kStatusDmaRead || integrity()) fail("read error: not DMA_READ, or INTEGRITY set");
    if (rd.active || !rd.buffer.empty()) fail("read error: restore ended before every read returned");
    if (in_use() >> 1 & 1) fail("read error: record not freed");
    expect_event(kEventRestoreFail, 33, "read error");
    std::printf("ok read error: status %d\n", r.status);
  }

  // a write error
  {
    Job job = placed(make_job(6, C256, OP_MODEXP, KT_NONE, 40), 1, 3);
    fill_job(job);
    wr.inject_err = true;
    top->i_status_clear = 1;
    drop_clear_at_spill_done = true;
    spill_done = Done{};
    drive_spill_req(job, 3);
    top->i_spill_req_valid = 1;
    do tick();
    while (!spill_req_taken && cycle < 100000000);
    top->i_spill_req_valid = 0;
    bool freed_early = false;
    while (!spill_done.valid && cycle < 100000000) {
      if (!(in_use() >> 3 & 1) && !wr.done.empty()) freed_early = true;
      tick();
    }
    wr.inject_err = false;
    if (spill_done.value || !write_error()) fail("write error: spill done ok or WRITE_ERROR clear");
    if (freed_early) fail("write error: record freed before the last response");
    tick();
    if ((in_use() >> 3 & 1) || !(record_free() >> 3 & 1)) fail("write error: record not freed");
    if (!events.empty()) fail("write error: an event counted");
    top->i_status_clear = 1;
    tick();
    top->i_status_clear = 0;
    tick();
    if (write_error()) fail("WRITE_ERROR not cleared");
    std::printf("ok write error\n");
  }

  // every record held, then all restored
  {
    std::vector<Job> jobs;
    for (int r = 0; r < 8; r++) {
      Job job = placed(make_job(8 + r, C256, OP_X25519, KT_NONE, r), r & 1, r >> 1);
      fill_job(job);
      spill(job, r);
      jobs.push_back(job);
    }
    if (record_free() != 0 || in_use() != 0xff) fail("eight held records");
    int gen[2] = {7, 0};
    for (int r = 7; r >= 0; r--)
      if (restore(jobs[r], r, gen).status != kStatusOk) fail("restore of one of eight records");
    if (record_free() != 0xff || in_use() != 0) fail("records not all free after the restores");
    events.clear();
    std::printf("ok eight records\n");
  }

  // reset in mid spill and mid restore, then the same context under a new key
  {
    Job job = placed(make_job(11, C1024, OP_MODEXP, KT_NONE, 12), 0, 0);
    fill_job(job);
    spill(job, 0, 500);
    reset_and_draw(5);
    if (in_use() != 0) fail("record in use after a reset in mid spill");
    SpillResult first = spill(job, 0);
    Bytes first_record = record_bytes(0, job.record_bytes());
    check_record(job, 0, first.iv, "after reset in mid spill");
    if (first.iv != 0) fail("spill counter not cleared by the key draw");
    int gen[2] = {4, 0};
    restore(job, 0, gen, 800);
    reset_and_draw(5);
    if (in_use() != 0 || status() != (1 << 10)) fail("status after a reset in mid restore");
    events.clear();
    SpillResult second = spill(job, 0);
    Bytes second_record = record_bytes(0, job.record_bytes());
    check_record(job, 0, second.iv, "after reset in mid restore");
    if (first.iv != second.iv) fail("IV after reset differs");
    if (first_record == second_record) fail("new key gave the same ciphertext");
    RestoreResult r = restore(job, 0, gen);
    if (r.status != kStatusOk) fail("restore after reset");
    std::printf("ok reset in mid spill and mid restore\n");
  }

  // requests are taken in the order they came, one transfer at a time
  {
    Job a = placed(make_job(13, C256, OP_X25519, KT_NONE, 5), 0, 0);
    Job b = placed(make_job(14, C256, OP_X25519, KT_NONE, 6), 1, 0);
    Job c = placed(make_job(15, C256, OP_X25519, KT_NONE, 7), 0, 1);
    fill_job(a);
    fill_job(c);
    spill(c, 6);
    fill_job(b);
    drive_spill_req(a, 4);
    top->i_spill_req_valid = 1;
    do tick();
    while (!spill_req_taken && cycle < 100000000);
    top->i_spill_req_valid = 0;
    int gen[2] = {9, 0};
    seq.loaded_count[c.slot[0]] = 0;
    rev.loaded_count[c.slot[0]] = 0;
    drive_restore_req(c, 6, gen);
    top->i_restore_req_valid = 1;
    tick();
    drive_spill_req(b, 5);
    top->i_spill_req_valid = 1;
    std::vector<char> order;
    int ends = 0;
    spill_done = Done{};
    restore_done = Done{};
    while (ends < 3 && cycle < 100000000) {
      tick();
      if (restore_req_taken) {
        order.push_back('r');
        top->i_restore_req_valid = 0;
      }
      if (spill_req_taken) {
        order.push_back('s');
        top->i_spill_req_valid = 0;
      }
      if (spill_done.valid || restore_done.valid) {
        ends++;
        spill_done = Done{};
        restore_done = Done{};
      }
    }
    if (order != std::vector<char>{'r', 's'}) fail("requests not taken in their order");
    if (in_use() != ((1 << 4) | (1 << 5))) fail("records after the ordered requests");
    for (int r = 4; r <= 5; r++) restore(r == 4 ? a : b, r, gen);
    events.clear();
    std::printf("ok request order\n");
  }

  // spill counter counts every start
  {
    uint64_t before = starts.empty() ? 0 : starts.back().iv;
    Job job = placed(make_job(12, C256, OP_X25519, KT_NONE, 1), 0, 0);
    fill_job(job);
    spill(job, 2);
    spill(job, 3);
    if (starts.size() < 2 || starts.back().iv != before + 2) fail("spill counter does not count each start");
  }

  if (seq.bad_xfer) fail("malformed spill transfers: " + std::to_string(seq.bad_xfer));
  top->final();
  std::printf("cycles %llu\n", (unsigned long long)cycle);
  if (failures) {
    std::printf("FAIL unit/spill (%d errors)\n", failures);
    return 1;
  }
  std::printf("PASS unit/spill\n");
  return 0;
}
