#pragma once

#include <array>
#include <cstdint>
#include <functional>

#include "descriptor.h"

namespace wdw {

constexpr int kGranules = 96;
constexpr int kFirstSystemGranule = 89;
constexpr uint8_t kSystemOwner = 0xFF;

struct Granule {
  bool valid = false;
  uint8_t owner = 0;
  uint8_t type = KEY_NONE;
  uint8_t class_code = 0;
  int first = 0;
  int count = 0;
};

struct Prediction {
  uint8_t status = ST_OK;
  Bytes output;
};

// host memory and fault map as the job sees them
struct HostView {
  std::function<Bytes(uint64_t address, size_t length)> read;
  std::function<bool(uint64_t address, size_t length, bool write)> faulted;
};

int key_granules(int type, int class_code);
size_t key_blob_bytes(int type, int class_code);
bool class_valid_for_op(int opcode, int class_code);
bool class_valid_for_key(int type, int class_code);

class Model {
 public:
  Model(bool has_4096, bool has_x25519);

  void reset();
  void set_ready(bool ready) { ready_ = ready; }

  // descriptor checks only, without touching memory or key store
  uint8_t check(const Descriptor& desc, uint8_t tenant) const;

  // full job, with its key store changes
  Prediction execute(const Descriptor& desc, uint8_t tenant, const HostView& host);

  size_t input_bytes(const Descriptor& desc) const;
  size_t output_bytes(const Descriptor& desc) const;

 private:
  struct Key {
    Bytes blob;
  };

  uint8_t check_key_use(const Descriptor& desc, uint8_t tenant, int type) const;
  uint8_t check_key_write(const Descriptor& desc, uint8_t tenant) const;
  uint8_t check_key_delete(const Descriptor& desc, uint8_t tenant) const;
  uint8_t validate_blob(int type, int class_code, const Bytes& blob) const;
  Prediction compute(const Descriptor& desc, const Bytes& input);
  bool built(int opcode, int class_code) const;
  bool names_key(const Descriptor& desc) const;
  void release(int first, int count);

  bool has_4096_;
  bool has_x25519_;
  bool ready_ = false;
  std::array<Granule, kGranules> granules_;
  std::array<Key, kGranules> keys_;
};

}  // namespace wdw
