#include "entropy.h"

#include "Vwdw_top.h"
#include "state.h"

namespace wdw {

void EntropySource::drive(Vwdw_top& top) {
  if (!valid_ && rng_.percent(valid_percent)) {
    valid_ = true;
    if (queued.empty()) {
      data_ = rng_.next();
    } else {
      data_ = queued.front();
      queued.erase(queued.begin());
    }
  }
  top.i_ent_valid = valid_;
  top.i_ent_data = valid_ ? data_ : 0;
}

void EntropySource::sample(Vwdw_top& top, bool in_reset) {
  if (!valid_ || !top.o_ent_ready) return;
  if (in_reset) {
    if (violations.size() < 8) violations.push_back("entropy word taken during reset");
    return;
  }
  taken.push_back(data_);
  valid_ = false;
}

void EntropySource::state(Archive& archive) { archive(valid_percent, queued, taken, violations, valid_, data_); }

}  // namespace wdw
