#include "spill_check.h"

#include <openssl/evp.h>

#include <cstdio>

#include <unordered_set>

#include "traffic.h"
#include "verilated.h"

namespace wdw {
namespace {

std::vector<SpillEvent>& event_log() {
  static std::vector<SpillEvent> events;
  return events;
}

// slots and lanes of each class, as in the size class table
constexpr int kSlots[7] = {1, 1, 2, 2, 2, 2, 3};
constexpr int kLanes[7] = {16, 16, 32, 32, 64, 64, 64};

int internal_op(uint8_t opcode) {
  switch (opcode) {
    case OP_MODEXP: return 1;
    case OP_RSA_PUB: return 2;
    case OP_RSA_SIGN: return 3;
    case OP_ECDSA_SIGN: return 4;
    case OP_ECDSA_VERIFY: return 5;
    case OP_ECDH: return 6;
    case OP_X25519: return 7;
    case OP_KEY_SETUP: return 8;
    default: return 0;
  }
}

bool split_job(const Descriptor& desc) {
  return desc.opcode == OP_RSA_SIGN || (desc.opcode == OP_KEY_SETUP && desc.key_type() == KEY_RSA_CRT);
}

int half_class(int class_code) { return class_code == C2048 ? C1024 : class_code == C3072 ? C1536 : C2048; }

// bits hi:lo of the little-endian 128-bit word at byte offset
uint64_t field(const Bytes& data, size_t offset, int hi, int lo) {
  uint64_t value = 0;
  for (int bit = hi; bit >= lo; bit--) value = value << 1 | ((data[offset + bit / 8] >> (bit % 8)) & 1);
  return value;
}

bool zero_bits(const Bytes& data, size_t offset, int hi, int lo) {
  for (int bit = lo; bit <= hi; bit++)
    if ((data[offset + bit / 8] >> (bit % 8)) & 1) return false;
  return true;
}

bool zero_bytes(const Bytes& data, size_t offset, size_t length) {
  for (size_t i = 0; i < length; i++)
    if (data[offset + i]) return false;
  return true;
}

Bytes iv_bytes(uint64_t iv) {
  Bytes out(12, 0);
  for (int i = 0; i < 8; i++) out[4 + i] = static_cast<uint8_t>(iv >> (56 - 8 * i));
  return out;
}

// counter-mode keystream from {iv, 2} on, to read a record's head before its identity is known
Bytes ctr_decrypt(const Bytes& key, uint64_t iv, const Bytes& ciphertext) {
  Bytes counter = iv_bytes(iv);
  counter.insert(counter.end(), {0, 0, 0, 2});
  Bytes out(ciphertext.size());
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  int length = 0;
  const bool ok = EVP_DecryptInit_ex(ctx, EVP_aes_256_ctr(), nullptr, key.data(), counter.data()) > 0 &&
                  EVP_DecryptUpdate(ctx, out.data(), &length, ciphertext.data(), static_cast<int>(ciphertext.size())) > 0;
  EVP_CIPHER_CTX_free(ctx);
  if (!ok) fail("OpenSSL AES-256-CTR failed");
  return out;
}

size_t table_record_bytes(const Descriptor& desc) {
  static const std::map<int, std::array<size_t, 7>> table = {
      {OP_MODEXP, {9296, 9296, 33872, 33872, 66640, 66640, 99408}},
      {OP_RSA_PUB, {0, 0, 0, 0, 66640, 66640, 99408}},
      {OP_RSA_SIGN, {0, 0, 0, 0, 72864, 72864, 71760}},
      {OP_ECDSA_SIGN, {16720, 16720, 0, 0, 0, 0, 0}},
      {OP_ECDSA_VERIFY, {16720, 16720, 0, 0, 0, 0, 0}},
      {OP_ECDH, {16720, 16720, 0, 0, 0, 0, 0}},
      {OP_X25519, {6992, 0, 0, 0, 0, 0, 0}},
  };
  static const std::array<size_t, 7> setup_mod = {4688, 4688, 15440, 15440, 29776, 29776, 44112};
  static const std::array<size_t, 7> setup_crt = {0, 0, 0, 0, 34976, 34976, 33872};
  const int code = desc.class_code();
  if (code > C4096) return 0;
  if (desc.opcode == OP_KEY_SETUP) {
    if (desc.key_type() == KEY_MOD || desc.key_type() == KEY_RSA_PUB) return setup_mod[code];
    if (desc.key_type() == KEY_RSA_CRT) return setup_crt[code];
    return 0;
  }
  auto row = table.find(desc.opcode);
  return row == table.end() ? 0 : row->second[code];
}

}  // namespace

const std::vector<SpillEvent>& spill_events() { return event_log(); }

std::vector<SpillSection> spill_sections(const Descriptor& desc) {
  const int code = desc.class_code();
  switch (desc.opcode) {
    case OP_MODEXP:
    case OP_RSA_PUB: return {{code, 64}};
    case OP_RSA_SIGN:
      if (code == C4096) return {{C2048, 69}};
      return {{half_class(code), 69}, {half_class(code), 69}};
    case OP_ECDSA_SIGN:
    case OP_ECDSA_VERIFY:
    case OP_ECDH: return {{code, 122}};
    case OP_X25519: return {{code, 46}};
    case OP_KEY_SETUP:
      if (desc.key_type() == KEY_MOD || desc.key_type() == KEY_RSA_PUB) return {{code, 28}};
      if (desc.key_type() == KEY_RSA_CRT) {
        if (code == C4096) return {{C2048, 32}};
        return {{half_class(code), 32}, {half_class(code), 32}};
      }
      return {};
    default: return {};
  }
}

// the table's figure, which must also be the sum of the sections
size_t spill_record_bytes(const Descriptor& desc) {
  const size_t figure = table_record_bytes(desc);
  size_t sum = 0;
  for (const SpillSection& section : spill_sections(desc))
    sum += spill::FIXED_BYTES + 8ull * section.variables * kSlots[section.class_code] * kLanes[section.class_code];
  if (figure != sum)
    fail(std::string("record size of ") + opcode_name(desc.opcode) + " class " + std::to_string(desc.class_code()) +
         ": table " + std::to_string(figure) + ", sections " + std::to_string(sum));
  return figure;
}

Bytes spill_identity(int record, int queue, uint8_t tenant, const Descriptor& desc) {
  Bytes out(16, 0);
  out[0] = static_cast<uint8_t>(record);
  out[1] = static_cast<uint8_t>(queue);
  out[2] = tenant;
  out[3] = static_cast<uint8_t>(desc.class_code());
  out[4] = desc.opcode;
  out[5] = desc.flags;
  return out;
}

bool spill_decrypt(const Bytes& key, uint64_t iv, const Bytes& aad, const Bytes& ciphertext,
                   const std::array<uint8_t, 16>& tag, Bytes& plaintext) {
  const Bytes nonce = iv_bytes(iv);
  plaintext.assign(ciphertext.size(), 0);
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  int length = 0;
  std::array<uint8_t, 16> expected = tag;
  bool ok = EVP_DecryptInit_ex(ctx, EVP_aes_256_gcm(), nullptr, nullptr, nullptr) > 0 &&
            EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr) > 0 &&
            EVP_DecryptInit_ex(ctx, nullptr, nullptr, key.data(), nonce.data()) > 0 &&
            EVP_DecryptUpdate(ctx, nullptr, &length, aad.data(), static_cast<int>(aad.size())) > 0 &&
            EVP_DecryptUpdate(ctx, plaintext.data(), &length, ciphertext.data(), static_cast<int>(ciphertext.size())) > 0 &&
            EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_TAG, 16, expected.data()) > 0;
  if (ok) ok = EVP_DecryptFinal_ex(ctx, plaintext.data() + length, &length) > 0;
  EVP_CIPHER_CTX_free(ctx);
  return ok;
}

SpillTracker::SpillTracker(World& world_ref, uint64_t base_address, int record_count)
    : world(world_ref), bench(world_ref.bench), base(base_address), records(record_count) {
  sys_rid_history_.push_back({0, world.host.system_requester});
  holder_queue_.fill(-1);
  state_.fill(0);
}

void SpillTracker::begin() {
  first_event_ = next_event_ = event_log().size();
  key_word_count_ = 0;
  key.clear();
  taken_at_begin_ = bench.entropy.taken.size();
  open_ = {};
  holder_queue_.fill(-1);
  state_.fill(0);
}

// the area is claimed here, so every other transfer must still fall in a buffer of its own
void SpillTracker::program(bool enable, int hold) {
  bench.write(spill::BASE_LO, static_cast<uint32_t>(base));
  bench.write(spill::BASE_HI, static_cast<uint32_t>(base >> 32));
  bench.write(spill::CTRL, spill::ctrl_value(enable, hold, records));
  world.claim(base, spill::STRIDE * static_cast<uint64_t>(records), world.host.system_requester);
}

void SpillTracker::set_sys_rid(uint16_t value) {
  const uint64_t issued = bench.cycle();
  bench.write(reg::SYS_RID, value);
  sys_rid_history_.push_back({issued, value});
}

uint16_t SpillTracker::sys_rid_at(uint64_t cycle) const {
  uint16_t value = sys_rid_history_.front().second;
  for (const auto& change : sys_rid_history_)
    if (change.first <= cycle) value = change.second;
  return value;
}

void SpillTracker::add_job(int queue, const Descriptor& desc) {
  jobs_.push_back(SpillJob{desc, queue});
  if (!counter_base_spills_.count(queue)) {
    counter_base_spills_[queue] = read_counter(bench, stats::spills(queue));
    counter_base_restores_[queue] = read_counter(bench, stats::restores(queue));
    counter_base_fails_[queue] = read_counter(bench, stats::restore_fails(queue));
  }
}

uint16_t SpillTracker::submit(int queue, const Descriptor& desc) {
  add_job(queue, desc);
  return world.submit(queue, desc);
}

uint32_t SpillTracker::status() { return bench.read(spill::STATUS); }

void SpillTracker::expect_present() const {
  if (key_word_count_ < 4)
    fail("the spill monitor of dv/coverage/wdw_spill_check.sv reported no key, so it is not in this build");
}

void SpillTracker::take_key() {
  key.clear();
  for (size_t i = 0; i < 4; i++)
    for (int j = 0; j < 8; j++) key.push_back(static_cast<uint8_t>(key_words_[i] >> (56 - 8 * j)));

  // no other client takes a word before the key
  const auto& taken = bench.entropy.taken;
  for (size_t i = 0; i < 4; i++)
    if (taken.size() <= taken_at_begin_ + i || taken[taken_at_begin_ + i] != key_words_[i])
      fail("key word " + std::to_string(i) + " " + hex(key_words_[i]) +
           " is not the word the entropy port gave at that place after reset");
}

const SpillJob* SpillTracker::find_job(const Bytes& head) const {
  const uint64_t in_addr = field(head, 16, 63, 0);
  const uint64_t out_addr = field(head, 16, 127, 64);
  for (const SpillJob& job : jobs_)
    if (job.desc.in_addr == in_addr && job.desc.out_addr == out_addr) return &job;
  return nullptr;
}

void SpillTracker::tick(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) {
    bench.tick(1);
    poll();
  }
}

void SpillTracker::poll() {
  auto& events = event_log();
  while (next_event_ < events.size()) {
    const SpillEvent event = events[next_event_++];
    const int r = event.record;
    if (r < 0 || r > 7) fail("spill monitor event names record " + std::to_string(r));
    const std::string where = "record " + std::to_string(r) + " at cycle " + std::to_string(event.cycle);
    static const char* const names[] = {"key word", "spill start", "tag store", "spill request",
                                        "restore request", "spill done", "restore done"};
    if (event.kind > SC_KEY_WORD && event.kind <= SC_RESTORE_DONE)
      std::printf("spill monitor: %s, %s, words %08x %08x\n", names[event.kind], where.c_str(), event.words[0],
                  event.words[1]);
    switch (event.kind) {
      case SC_KEY_WORD:
        if (key_word_count_ < 4) key_words_[key_word_count_] = static_cast<uint64_t>(event.words[1]) << 32 | event.words[0];
        if (++key_word_count_ == 4) take_key();
        break;
      case SC_SPILL_START:
        if (key.empty()) fail("a spill started before the key was drawn, " + where);
        if (r >= records) fail("spill into " + where + " at or above RECORDS " + std::to_string(records));
        if (state_[r] == 1) fail("spill into " + where + " while another spill writes it");
        state_[r] = 1;
        open_[r] = Open{true, event.cycle, static_cast<uint64_t>(event.words[1]) << 32 | event.words[0],
                        bench.axi.log.size()};

        // the counter starts at 0 with the key and counts every spill, an abandoned one included
        if (open_[r].iv != static_cast<uint64_t>(spill_starts))
          fail("spill into " + where + " takes IV " + hex(open_[r].iv) + ", " + std::to_string(spill_starts) +
               " spills started before it under this key");
        spill_starts++;
        break;
      case SC_TAG_STORE: {
        if (!open_[r].active) fail("tag stored for " + where + " with no spill started");
        SpillRecord record;
        record.start_cycle = open_[r].start_cycle;
        record.store_cycle = event.cycle;
        record.record = r;
        record.iv = open_[r].iv;
        for (int k = 0; k < 16; k++) record.tag[k] = static_cast<uint8_t>(event.words[k / 4] >> (8 * (k % 4)));
        record.sys_rid = sys_rid_at(open_[r].start_cycle);
        check_record(record);
        check_area_transfers(record, open_[r].log_index);
        open_[r].active = false;
        state_[r] = 2;
        holder_queue_[r] = record.queue;
        spills_of_job[record.cookie]++;
        stored.push_back(record);
        if (on_store) on_store(stored.back());
        break;
      }
      case SC_SPILL_DONE:
        if (!event.words[1]) {
          failed_spills++;
          open_[r].active = false;
          state_[r] = 0;
        }
        break;
      case SC_SPILL_REQ:
        if (on_spill_request) on_spill_request(static_cast<int>(event.words[1] & 0x3F));
        break;
      case SC_RESTORE_REQ:
        if (state_[r] != 2) fail("restore of " + where + ", which holds no stored spill");
        state_[r] = 3;
        restore_from_log_[r] = bench.axi.log.size();
        restore_cycle_[r] = event.cycle;
        restore_requests++;
        break;
      case SC_RESTORE_DONE: {
        const int queue = holder_queue_[r];
        if (event.words[1] == ST_OK) restores_ok[queue]++;
        else restores_failed[queue]++;
        check_restore_reads(r);
        state_[r] = 0;
        if (on_restore_done) on_restore_done(r, static_cast<int>(event.words[1]));
        break;
      }
      default:
        break;
    }
  }
}

// decrypts the record as the host holds it and checks its identity, tag and layout
void SpillTracker::check_record(SpillRecord& record) {
  const uint64_t start = base + spill::STRIDE * static_cast<uint64_t>(record.record);
  const std::string what = "spill into record " + std::to_string(record.record) + " stored at cycle " +
                           std::to_string(record.store_cycle);
  if (key.empty()) fail(what + " came before the monitor saw the key");

  Bytes head = ctr_decrypt(key, record.iv, bench.memory.read(start, 2 * 16));
  const SpillJob* job = find_job(head);
  if (!job) fail(what + ": context word 1 names buffers " + hex(field(head, 16, 63, 0)) + " and " +
                 hex(field(head, 16, 127, 64)) + " of no job of the test");
  const Descriptor& desc = job->desc;
  const QueueConfig& config = world.host.config(job->queue);
  record.queue = job->queue;
  record.cookie = desc.cookie;
  record.length = spill_record_bytes(desc);
  if (!record.length) fail(what + " holds a " + opcode_name(desc.opcode) + ", which is never spilled");
  record.ciphertext = bench.memory.read(start, record.length);

  const Bytes aad = spill_identity(record.record, job->queue, config.tenant, desc);
  if (!spill_decrypt(key, record.iv, aad, record.ciphertext, record.tag, record.plaintext))
    fail(what + " (" + opcode_name(desc.opcode) + " of queue " + std::to_string(job->queue) +
         ") does not match its tag under the key, IV " + hex(record.iv) + " and identity " + to_hex(aad));

  // sections
  const Bytes& plain = record.plaintext;
  const std::vector<SpillSection> sections = spill_sections(desc);
  size_t offset = 0;
  for (size_t s = 0; s < sections.size(); s++) {
    const SpillSection& section = sections[s];
    const std::string part = what + " section " + std::to_string(s) + ": ";
    const int segments = kLanes[section.class_code] / 16;

    // bank words, kept for the search of host memory
    const size_t bank_words = static_cast<size_t>(section.variables) * kSlots[section.class_code] *
                              kLanes[section.class_code];
    bool bank_set = false;
    for (size_t j = 0; j < bank_words; j++) {
      uint64_t value = 0;
      for (int b = 7; b >= 0; b--) value = value << 8 | plain[offset + spill::FIXED_BYTES + 8 * j + b];
      const uint32_t low = static_cast<uint32_t>(value), high = static_cast<uint32_t>(value >> 32);
      if (low >= 0x10000 && high >= 0x10000 && low != high) bank_words_.insert(value);
      bank_set |= value != 0;
    }

    // a job is spilled only after it has run, so its bank holds its operands
    if (!bank_set)
      fail(part + "all " + std::to_string(bank_words) + " bank words are 0, so the bank was cleared under the " +
           opcode_name(desc.opcode) + " of queue " + std::to_string(job->queue));

    // context word 0, the job fields
    const uint64_t mask = field(plain, offset, 10, 7);
    const uint64_t aligned = (1u << segments) - 1;
    bool mask_ok = false;
    for (int lead = 0; lead < 4; lead += segments) mask_ok |= mask == aligned << lead;
    if (!mask_ok) fail(part + "segment mask " + hex(mask) + " for " + std::to_string(segments) + " segments");
    const uint64_t class_field = field(plain, offset, 13, 11);
    if (class_field != static_cast<uint64_t>(desc.class_code()) &&
        !(split_job(desc) && class_field == static_cast<uint64_t>(section.class_code)))
      fail(part + "class " + std::to_string(class_field));
    const struct {
      const char* name;
      int hi, lo;
      uint64_t expected;
    } fields[] = {
        {"operation", 17, 14, static_cast<uint64_t>(internal_op(desc.opcode))},
        {"queue", 23, 18, static_cast<uint64_t>(job->queue)},
        {"tenant", 31, 24, config.tenant},
        {"requester ID", 47, 32, config.requester},
        {"descriptor flags", 55, 48, desc.flags},
        {"key handle", 62, 56, static_cast<uint64_t>(desc.handle & 0x7F)},
        {"exponent length", 78, 63, desc.exp_bits},
        {"system job", 79, 79, 0},
        {"blinding pair half written", 80, 80, 0},
        {"last macro-instruction issued", 83, 83, 0},
        {"failure status", 92, 85, 0},
        {"failed", 93, 93, 0},
    };
    for (const auto& item : fields) {
      const uint64_t seen = field(plain, offset, item.hi, item.lo);
      if (seen != item.expected)
        fail(part + item.name + " " + hex(seen) + ", expected " + hex(item.expected));
    }
    if (sections.size() == 1 && !zero_bits(plain, offset, 102, 94))
      fail(part + "end status or ended set in a job of one section");
    if (!zero_bits(plain, offset, 127, 103)) fail(part + "unused bits 127:103 of context word 0 set");

    // buffers, registers and bit buffer
    if (field(plain, offset + 16, 63, 0) != desc.in_addr || field(plain, offset + 16, 127, 64) != desc.out_addr)
      fail(part + "context word 1 does not hold the job's buffer addresses");
    if (!zero_bits(plain, offset + 32, 127, 123)) fail(part + "unused bits 127:123 of context word 2 set");
    if (!zero_bits(plain, offset + 48, 127, 123)) fail(part + "unused bits 127:123 of context word 3 set");
    // A wrong bit-buffer count is reported by finish, because it shows in records of jobs spilled
    // again after a restore, and failing here would end a test before the restore it aims at.
    const uint64_t written = field(plain, offset + 48, 114, 108);
    if (written > 64) late_fault(part + "bit buffer reports " + std::to_string(written) + " entries written");
    for (uint64_t entry = written; entry < 64; entry++) {
      const size_t word = offset + 16 * (4 + entry / 2);
      const bool clear = entry % 2 == 0 ? zero_bits(plain, word, 127, 64) : zero_bits(plain, word, 63, 0);
      if (!clear) {
        late_fault(part + "bit-buffer entry " + std::to_string(entry) + " is not zero, " + std::to_string(written) +
                   " written");
        break;
      }
    }

    // operand and its status
    const size_t status = offset + spill::CONTEXT_BYTES + spill::OPERAND_BYTES;
    const uint64_t words = field(plain, status, 8, 0);
    if (words > 128) fail(part + "operand word count " + std::to_string(words));
    if (!zero_bits(plain, status, 127, 10)) fail(part + "unused bits of the operand status set");
    for (uint64_t beat = (words + 3) / 4; beat < 32; beat++)
      if (!zero_bytes(plain, offset + spill::CONTEXT_BYTES + 16 * beat, 16))
        fail(part + "operand beat " + std::to_string(beat) + " past " + std::to_string(words) + " words is not zero");

    offset += spill::FIXED_BYTES + 8 * bank_words;
  }
  if (offset != record.length) fail(what + ": sections add up to " + std::to_string(offset) + " bytes");
}

// the spill wrote each byte of its record once, nothing past it, with the SYS_RID of its start
void SpillTracker::check_area_transfers(const SpillRecord& record, size_t from_log) const {
  const uint64_t start = base + spill::STRIDE * static_cast<uint64_t>(record.record);
  std::vector<int> beats(record.length / 16, 0);
  const auto& log = bench.axi.log;
  for (size_t i = from_log; i < log.size(); i++) {
    const Transfer& transfer = log[i];
    const uint64_t end = transfer.address + 16ull * transfer.beats;
    if (!transfer.write || end <= start || transfer.address >= start + spill::STRIDE) continue;
    const std::string what = "spill write at " + hex(transfer.address) + " in cycle " + std::to_string(transfer.cycle);
    if (transfer.address < start || end > start + record.length)
      fail(what + " of " + std::to_string(transfer.beats) + " beats is outside the " + std::to_string(record.length) +
           "-byte record " + std::to_string(record.record));
    if (transfer.user != record.sys_rid)
      fail(what + " carries AxUSER " + hex(transfer.user) + ", SYS_RID was " + hex(record.sys_rid));
    for (uint64_t beat = (transfer.address - start) / 16; beat < (end - start) / 16; beat++) beats[beat]++;
  }
  for (size_t beat = 0; beat < beats.size(); beat++)
    if (beats[beat] != 1)
      fail("record " + std::to_string(record.record) + " beat " + std::to_string(beat) + " was written " +
           std::to_string(beats[beat]) + " times by its spill");
}

// a restore read each byte of the held record once, with the SYS_RID of its start
void SpillTracker::check_restore_reads(int r) const {
  const SpillRecord* record = nullptr;
  for (auto it = stored.rbegin(); it != stored.rend(); ++it)
    if (it->record == r) {
      record = &*it;
      break;
    }
  if (!record) fail("restore of record " + std::to_string(r) + " with no spill seen");
  const uint64_t start = base + spill::STRIDE * static_cast<uint64_t>(r);
  const uint16_t rid = sys_rid_at(restore_cycle_[r]);
  std::vector<int> beats(record->length / 16, 0);
  const auto& log = bench.axi.log;
  for (size_t i = restore_from_log_[r]; i < log.size(); i++) {
    const Transfer& transfer = log[i];
    const uint64_t end = transfer.address + 16ull * transfer.beats;
    if (transfer.write || end <= start || transfer.address >= start + spill::STRIDE) continue;
    const std::string what = "restore read at " + hex(transfer.address) + " in cycle " + std::to_string(transfer.cycle);
    if (transfer.address < start || end > start + record->length)
      fail(what + " is outside the " + std::to_string(record->length) + "-byte record " + std::to_string(r));
    if (transfer.user != rid) fail(what + " carries AxUSER " + hex(transfer.user) + ", SYS_RID was " + hex(rid));
    for (uint64_t beat = (transfer.address - start) / 16; beat < (end - start) / 16; beat++) beats[beat]++;
  }
  for (size_t beat = 0; beat < beats.size(); beat++)
    if (beats[beat] != 1)
      fail("record " + std::to_string(r) + " beat " + std::to_string(beat) + " was read " +
           std::to_string(beats[beat]) + " times by its restore");
}

int SpillTracker::in_use_count() const {
  int count = 0;
  for (int state : state_) count += state != 0;
  return count;
}

int SpillTracker::held_count() const {
  int count = 0;
  for (int state : state_) count += state == 2;
  return count;
}

const SpillRecord* SpillTracker::held(int r) const {
  if (state_[r] != 2) return nullptr;
  for (auto it = stored.rbegin(); it != stored.rend(); ++it)
    if (it->record == r) return &*it;
  return nullptr;
}

std::vector<Done> SpillTracker::wait(const std::vector<int>& queues, size_t count, uint64_t limit) {
  std::vector<Done> out;
  const uint64_t end = bench.cycle() + limit;
  while (out.size() < count) {
    if (bench.cycle() >= end)
      fail("timeout waiting for " + std::to_string(count) + " completions, " + std::to_string(out.size()) + " came");
    tick(1);
    Done done;
    for (int q : queues)
      while (world.host.poll(q, done)) out.push_back(done);
  }
  return out;
}

void SpillTracker::late_fault(const std::string& reason) {
  std::printf("spill record check: %s\n", reason.c_str());
  late_faults_.push_back(reason);
}

void SpillTracker::finish(bool check_counters) {
  poll();
  if (!late_faults_.empty())
    fail(late_faults_.front() + (late_faults_.size() > 1
                                     ? " (and " + std::to_string(late_faults_.size() - 1) + " more record faults)"
                                     : std::string()));

  // every area transfer falls in a record below RECORDS
  const uint64_t area_end = base + spill::STRIDE * 8;
  std::vector<Transfer> others;
  for (const Transfer& transfer : bench.axi.log) {
    const uint64_t end = transfer.address + 16ull * transfer.beats;
    if (end <= base || transfer.address >= area_end) {
      others.push_back(transfer);
      continue;
    }
    if (transfer.address < base || end > base + spill::STRIDE * static_cast<uint64_t>(records))
      fail(std::string(transfer.write ? "write" : "read") + " at " + hex(transfer.address) + " in cycle " +
           std::to_string(transfer.cycle) + " is outside the records of the spill area");
  }

  // the other transfers against their buffers, without the area, whose requester ID changes with SYS_RID
  std::vector<Transfer> all = bench.axi.log;
  bench.axi.log = others;
  world.finish_test();
  bench.axi.log = all;

  if (check_counters) {
    std::map<int, int> spills;
    for (const SpillRecord& record : stored) spills[record.queue]++;
    for (const auto& base_count : counter_base_spills_) {
      const int q = base_count.first;
      const uint64_t seen_spills = read_counter(bench, stats::spills(q)) - counter_base_spills_[q];
      const uint64_t seen_restores = read_counter(bench, stats::restores(q)) - counter_base_restores_[q];
      const uint64_t seen_fails = read_counter(bench, stats::restore_fails(q)) - counter_base_fails_[q];
      const std::string queue = " of queue " + std::to_string(q);
      if (seen_spills != static_cast<uint64_t>(spills[q]))
        fail("Q_SPILLS" + queue + " counted " + std::to_string(seen_spills) + ", " + std::to_string(spills[q]) +
             " tags were stored");
      if (seen_restores != static_cast<uint64_t>(restores_ok[q]))
        fail("Q_RESTORES" + queue + " counted " + std::to_string(seen_restores) + ", " +
             std::to_string(restores_ok[q]) + " restores matched");
      if (seen_fails != static_cast<uint64_t>(restores_failed[q]))
        fail("Q_RESTORE_FAILS" + queue + " counted " + std::to_string(seen_fails) + ", " +
             std::to_string(restores_failed[q]) + " restores failed");
    }
  }

  // no bank word of any record is in host memory outside the area
  std::unordered_set<uint64_t> secrets(bank_words_.begin(), bank_words_.end());
  for (uint64_t page : bench.memory.page_bases()) {
    if (page >= base && page < area_end) continue;
    const Bytes data = bench.memory.read(page, HostMemory::kPageBytes + 7);
    for (size_t i = 0; i < HostMemory::kPageBytes; i++) {
      uint64_t value = 0;
      for (int b = 7; b >= 0; b--) value = value << 8 | data[i + b];
      if (secrets.count(value)) fail("bank word " + hex(value) + " of a record is in clear at " + hex(page + i));
    }
  }
  std::printf("spill: %zu records checked, %d spills started, %d abandoned, %d restores requested, "
              "%zu distinct bank words searched for\n",
              stored.size(), spill_starts, failed_spills, restore_requests, secrets.size());
}

}  // namespace wdw

extern "C" void wdw_spill_check_event(int kind, int record, int word0, int word1, int word2, int word3) {
  const uint64_t cycle = Verilated::threadContextp() ? Verilated::threadContextp()->time() : 0;
  wdw::event_log().push_back(wdw::SpillEvent{
      cycle, kind, record,
      {static_cast<uint32_t>(word0), static_cast<uint32_t>(word1), static_cast<uint32_t>(word2),
       static_cast<uint32_t>(word3)}});
}
