#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <type_traits>

#include "Vwdw_top.h"
#include "bench.h"
#include "state.h"
#include "verilated.h"
#include "verilated_save.h"

namespace wdw {
namespace {

// model state in memory, only to fingerprint it
class ModelImage : public VerilatedSerialize {
 public:
  ~ModelImage() override { flush(); }
  void flush() override {
    bytes.append(reinterpret_cast<const char*>(m_bufp), static_cast<size_t>(m_cp - m_bufp));
    m_cp = m_bufp;
  }
  std::string bytes;
};

class ModelReader : public VerilatedDeserialize {
 public:
  explicit ModelReader(const std::string& bytes) : bytes_(bytes) { m_endp = m_bufp; }
  void fill() override {
    const size_t kept = static_cast<size_t>(m_endp - m_cp);
    std::memmove(m_bufp, m_cp, kept);
    m_cp = m_bufp;
    m_endp = m_bufp + kept;
    const size_t count = std::min(bufferSize() - kept, bytes_.size() - position_);
    std::memcpy(m_endp, bytes_.data() + position_, count);
    position_ += count;
    m_endp += count;
  }
  bool finished() const { return position_ == bytes_.size() && m_cp == m_endp; }

 private:
  const std::string& bytes_;
  size_t position_ = 0;
};

// Rng keeps its engine as its only member, and a standard-layout object shares its address
// with that member, so the engine is reached without a change to the model library.
std::mt19937_64& engine_of(Rng& rng) {
  static_assert(std::is_standard_layout_v<Rng> && sizeof(Rng) == sizeof(std::mt19937_64));
  return *reinterpret_cast<std::mt19937_64*>(&rng);
}

std::string snapshot_path(const std::string& dir, const std::string& point, uint64_t seed, uint64_t key) {
  char name[96];
  std::snprintf(name, sizeof name, "/%s.seed%llu.%016llx.snap", point.c_str(), static_cast<unsigned long long>(seed),
                static_cast<unsigned long long>(key));
  return dir + name;
}

}  // namespace

void Bench::state(Archive& archive) {
  archive(seed, watchdog, in_reset, cycle_, reset_edges_, engine_of(rng), memory, axi, lite, entropy);
}

uint64_t Bench::fingerprint() {
  Archive bench_state;
  state(bench_state);
  ModelImage model;
  model << *top;
  model.flush();
  return std::hash<std::string>{}(bench_state.image()) ^ (std::hash<std::string>{}(model.bytes) * 3);
}

Checkpoint Bench::checkpoint() {
  Archive image;
  state(image);
  Checkpoint point;
  point.testbench = image.image();
  {
    ModelImage design;
    design << context.get();
    design << *top;
    design.flush();
    point.design.swap(design.bytes);
  }
  return point;
}

void Bench::rewind(const Checkpoint& point) {
  ModelReader design(point.design);
  design >> context.get();
  design >> *top;
  if (!design.finished()) fail("design checkpoint has bytes left over");
  Archive saved(point.testbench);
  state(saved);
  if (!saved.finished()) fail("testbench checkpoint has bytes left over");
  check_protocol();
}

// A snapshot is used only when the testbench and the design are exactly as they were when the
// snapshot run reached the same point, so a test that changes timing or memory first boots.
bool Bench::resume(const std::string& point) {
  if (snapshot_dir.empty()) return false;
  entry_key_ = fingerprint();
  if (make_snapshots) return false;

  const std::string path = snapshot_path(snapshot_dir, point, seed, entry_key_);
  if (FILE* probe = std::fopen(path.c_str(), "rb")) std::fclose(probe);
  else return false;

  std::string image;
  VerilatedRestore in;
  in.open(path);
  if (!in.isOpen()) fail("cannot open " + path);
  in >> image;
  in >> context.get();
  in >> *top;
  in.close();
  check_protocol();

  Archive saved(image);
  state(saved);
  if (!saved.finished()) fail("state image of " + path + " has bytes left over");
  restored = point;
  return true;
}

void Bench::record(const std::string& point) {
  if (!make_snapshots) return;
  Archive image;
  state(image);
  const std::string path = snapshot_path(snapshot_dir, point, seed, entry_key_);
  const std::string partial = path + ".part";
  {
    VerilatedSave out;
    out.open(partial);
    if (!out.isOpen()) fail("cannot write " + partial);
    std::string bytes = image.image();
    out << bytes;
    out << context.get();
    out << *top;
  }
  check_protocol();
  if (std::rename(partial.c_str(), path.c_str()) != 0) fail("cannot rename " + partial);
  std::printf("snapshot %s\n", path.c_str());
}

}  // namespace wdw
