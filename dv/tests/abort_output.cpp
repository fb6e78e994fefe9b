#include <algorithm>
#include <cstdio>
#include <iterator>
#include <map>
#include <string>
#include <vector>

#include "support.h"
#include "watch.h"

namespace wdw {
namespace {

constexpr int kQueue = 21;
constexpr uint8_t kTenant = 0x35;
constexpr uint64_t kStride = 2000;
constexpr uint64_t kKept = 8 * kStride;
constexpr uint64_t kWindow = 64;
constexpr uint64_t kRecordLimit = 500000;

// a stretch of the output buffer with a store of its own, such as r or s of a signature
struct Part {
  std::string name;
  size_t offset;
  size_t length;
};

// offsets in trial order, runs of consecutive values joined
std::string ranges(const std::vector<long long>& offsets) {
  std::string text;
  for (size_t i = 0; i < offsets.size();) {
    size_t j = i;
    while (j + 1 < offsets.size() && offsets[j + 1] == offsets[j] - 1) j++;
    text += (i ? ", " : "") + std::to_string(offsets[i]);
    if (j > i) text += " to " + std::to_string(offsets[j]);
    i = j + 1;
  }
  return text;
}

struct Trial {
  uint64_t answered = 0;
  uint8_t status = 0;
  Bytes output;
};

// Runs one submitted job again and again from checkpoints of its own run, each time with
// CTRL.ABORT of its queue written at another cycle, and keeps every outcome.
class AbortSweep {
 public:
  AbortSweep(World& world, int queue, const Descriptor& desc, std::vector<Part> parts)
      : bench_(world.bench), saved_(world), queue_(queue), desc_(desc), parts_(std::move(parts)),
        first_write_(parts_.size(), 0) {
    start_ = bench_.cycle();
    points_[start_] = bench_.checkpoint();
  }

  void reference();
  void search(size_t part, uint64_t before);
  void finish(const std::string& test);

 private:
  const Trial& trial(uint64_t at);
  void keep_point();
  void add_point(uint64_t at);
  bool written(const Trial& trial, const Part& part) const;
  std::string outcome(const Trial& trial, bool& good) const;

  Bench& bench_;
  const World saved_;
  int queue_;
  Descriptor desc_;
  std::vector<Part> parts_;
  std::vector<uint64_t> first_write_;
  uint64_t start_ = 0;
  uint64_t simulated_ = 0;
  Bytes result_;
  std::map<uint64_t, Checkpoint> points_;
  std::map<uint64_t, Trial> trials_;
};

// Checkpoints of the run without an abort are spaced by kStride. Only those of the last kKept
// cycles are kept, and those in front of a first write that is already seen, to bound the memory.
void AbortSweep::keep_point() {
  const uint64_t now = bench_.cycle();
  points_[now] = bench_.checkpoint();
  for (auto point = std::next(points_.begin()); point != points_.end();) {
    bool needed = point->first + kKept >= now;
    for (uint64_t first : first_write_)
      if (first && point->first + kKept >= first) needed = true;
    point = needed ? std::next(point) : points_.erase(point);
  }
}

void AbortSweep::reference() {
  World world(saved_);
  Watch watch;
  watch.begin();
  size_t seen = bench_.axi.log.size();
  Done done;
  const uint64_t end = bench_.cycle() + 3000000;
  while (!world.host.poll(queue_, done)) {
    if (bench_.cycle() >= end) fail("the job gave no completion record without an abort");
    bench_.tick();
    for (; seen < bench_.axi.log.size(); seen++) {
      const Transfer& transfer = bench_.axi.log[seen];
      if (!transfer.write) continue;
      for (size_t i = 0; i < parts_.size(); i++) {
        const uint64_t low = desc_.out_addr + parts_[i].offset;
        if (!first_write_[i] && transfer.address < low + parts_[i].length && transfer.address + 16ull * transfer.beats > low)
          first_write_[i] = transfer.cycle;
      }
    }
    if ((bench_.cycle() - start_) % kStride == 0 && !first_write_.back()) keep_point();
  }
  simulated_ += bench_.cycle() - start_;
  world.check(done);
  expect_status(done, ST_OK);
  result_ = world.output_of(desc_);

  for (size_t i = 0; i < parts_.size(); i++) {
    expect(first_write_[i] != 0, "no AW reached " + parts_[i].name + " in the run without an abort");
    std::printf("first AW of %s at cycle %llu, %llu cycles after the TAIL write\n", parts_[i].name.c_str(),
                static_cast<unsigned long long>(first_write_[i]),
                static_cast<unsigned long long>(first_write_[i] - start_));
  }
  for (size_t i = watch.first(); i < watch.size(); i++) {
    const WatchEvent& event = watch.events()[i];
    if (event.kind == EV_STORE)
      std::printf("RV_STORE taken at cycle %llu, %lld cycles before the first output AW\n",
                  static_cast<unsigned long long>(event.cycle),
                  static_cast<long long>(first_write_[0]) - static_cast<long long>(event.cycle));
  }
}

const Trial& AbortSweep::trial(uint64_t at) {
  auto found = trials_.find(at);
  if (found != trials_.end()) return found->second;

  auto point = std::prev(points_.upper_bound(at));
  bench_.rewind(point->second);
  World world(saved_);
  Trial result;
  try {
    bench_.tick(at - bench_.cycle());
    bench_.write(reg::queue(queue_, reg::Q_CTRL), reg::QCTRL_ENABLE | reg::QCTRL_ABORT);
    result.answered = bench_.cycle();
    Done done = world.host.wait(queue_, kRecordLimit);
    result.status = done.record.status;
    result.output = world.output_of(desc_);
  } catch (const TestFailure& error) {
    fail(std::string(error.what()) + ", in the run with the abort written " +
         std::to_string(static_cast<long long>(first_write_[0]) - static_cast<long long>(at)) +
         " cycles before the first output AW");
  }
  simulated_ += bench_.cycle() - point->first;
  return trials_[at] = result;
}

void AbortSweep::add_point(uint64_t at) {
  if (points_.count(at)) return;
  auto point = std::prev(points_.upper_bound(at));
  bench_.rewind(point->second);
  bench_.tick(at - bench_.cycle());
  simulated_ += at - point->first;
  points_[at] = bench_.checkpoint();
}

bool AbortSweep::written(const Trial& trial, const Part& part) const {
  const Bytes& guard = saved_.guard.at(desc_.out_addr);
  for (size_t i = part.offset; i < part.offset + part.length; i++)
    if (trial.output[i] != guard[i]) return true;
  return false;
}

std::string AbortSweep::outcome(const Trial& trial, bool& good) const {
  if (trial.status == ST_OK) {
    good = trial.output == result_;
    return good ? "OK" : "OK with a wrong output";
  }
  std::string text = status_name(trial.status);
  const Bytes& guard = saved_.guard.at(desc_.out_addr);
  bool touched = false;
  for (const Part& part : parts_) {
    size_t changed = 0;
    for (size_t i = part.offset; i < part.offset + part.length; i++) changed += trial.output[i] != guard[i];
    touched |= changed != 0;
    text += (&part == &parts_.front() ? " with " : ", ") + part.name +
            (changed ? " written (" + std::to_string(changed) + " of " + std::to_string(part.length) + " bytes)"
                     : " untouched");
  }
  good = trial.status == ST_ABORTED && !touched;
  return text;
}

// A binary search finds the latest abort that leaves the part unwritten, and every cycle of a
// window around it is then tried. Aborts answered before the part's first AW are searched.
void AbortSweep::search(size_t part, uint64_t before) {
  const Part& target = parts_[part];
  const uint64_t first = first_write_[part];
  uint64_t low = std::max(first - before, start_);
  uint64_t high = first - 16;
  expect(!written(trial(low), target),
         "an abort written " + std::to_string(before) + " cycles before the first AW of " + target.name + " left it written");
  expect(written(trial(high), target),
         "an abort written 16 cycles before the first AW of " + target.name + " left it unwritten");
  while (high - low > 1) {
    const uint64_t middle = low + (high - low) / 2;
    (written(trial(middle), target) ? high : low) = middle;
  }
  std::printf("%s: latest abort that leaves it unwritten answered %llu cycles before its first AW\n",
              target.name.c_str(), static_cast<unsigned long long>(first - trials_.at(low).answered));

  const uint64_t begin = high - kWindow / 2;
  add_point(begin);
  for (uint64_t at = begin; at < begin + kWindow; at++) trial(at);
}

void AbortSweep::finish(const std::string& test) {
  std::map<std::string, std::vector<long long>> faults;
  size_t runs = 0;
  for (const auto& entry : trials_) {
    const Trial& run = entry.second;
    bool good = false;
    const std::string text = outcome(run, good);
    const long long offset = static_cast<long long>(first_write_[0]) - static_cast<long long>(run.answered);
    std::printf("abort answered %lld cycles %s the first output AW: %s\n", offset < 0 ? -offset : offset,
                offset < 0 ? "after" : "before", text.c_str());
    if (!good) faults[text].push_back(offset);
    runs++;
  }
  std::printf("%s: %zu runs with an abort, simulated %llu cycles in all\n", test.c_str(), runs,
              static_cast<unsigned long long>(simulated_));
  if (faults.empty()) return;

  std::string reason;
  for (const auto& fault : faults) {
    reason += reason.empty() ? "" : "; ";
    reason += fault.first + " when the abort was answered " + ranges(fault.second) + " cycles before the first output AW";
  }
  fail(reason);
}

Descriptor system_modexp(World& world, const BIGNUM* base, const BIGNUM* exponent, int bits) {
  Descriptor desc = world.job(OP_MODEXP, C256, concat({bn_to_be(base, 32), bn_to_be(exponent, 32)}), 32);
  desc.handle = 89;
  desc.exp_bits = static_cast<uint16_t>(bits);
  return desc;
}

void start_alone(World& world) {
  world.start();
  fixed_timing(world.bench, 10);
  world.bench.write(reg::SLICE, 4096);
  world.queue(kQueue, kTenant);
}

}  // namespace

// The status of a job is fixed when its program issues the conversion of its output, so an
// abort must give OK with the whole output or ABORTED with the buffer untouched at every cycle.
WDW_TEST(top_abort_output_modexp) {
  World world(bench);
  start_alone(world);
  Bn base = bn_random_below(bench.rng, curve_for_class(C256).p.get());
  Bn exponent = bn_word(0x80 | bench.rng.below(0x80));
  Descriptor desc = system_modexp(world, base.get(), exponent.get(), 8);
  world.submit(kQueue, desc);

  AbortSweep sweep(world, kQueue, desc, {{"the output", 0, 32}});
  sweep.reference();
  sweep.search(0, 2000);
  sweep.finish("top_abort_output_modexp");
  world.finish_test();
}

// r and s are stored one after the other, so both stores are swept
WDW_TEST(top_abort_output_ecdsa) {
  World world(bench);
  start_alone(world);
  Bn d = random_scalar(bench, C256);
  Bn nonce = random_scalar(bench, C256);
  Descriptor desc = ecdsa_sign_job(world, C256, 0, bench.rng.bytes(32), nonce.get(), d.get());
  world.submit(kQueue, desc);

  AbortSweep sweep(world, kQueue, desc, {{"r", 0, 32}, {"s", 32, 32}});
  sweep.reference();
  sweep.search(0, 4000);
  sweep.search(1, 4000);
  sweep.finish("top_abort_output_ecdsa");
  world.finish_test();
}

// the recombination of the halves converts the signature
WDW_TEST(top_abort_output_rsa) {
  World world(bench);
  start_alone(world);
  const RsaKey key = case_rsa_key(C2048, 3);
  world.run(kQueue, world.key_setup(KEY_RSA_CRT, C2048, 0, rsa_crt_blob(key, 256)), ST_OK, 4000000);
  Bn m = bn_random_below(bench.rng, key.n.get());
  Descriptor desc = world.job(OP_RSA_SIGN, C2048, bn_to_be(m.get(), 256), 256);
  world.submit(kQueue, desc);

  AbortSweep sweep(world, kQueue, desc, {{"the signature", 0, 256}});
  sweep.reference();
  sweep.search(0, 8000);
  sweep.finish("top_abort_output_rsa");
  world.finish_test();
}

}  // namespace wdw
