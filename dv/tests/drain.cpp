#include <cstdio>

#include "support.h"
#include "traffic.h"
#include "watch.h"

namespace wdw {
namespace {

#if WDW_HAS_4096
constexpr int kLargest = C4096;
#else
constexpr int kLargest = C3072;
#endif
constexpr int kOpcodePmul = 11;

struct Tenant {
  int queue;
  int handle;
  int class_code;
  Bn modulus;
};

Tenant add_tenant(World& world, int queue, uint8_t id, int handle, int class_code) {
  world.queue(queue, id, 4);
  Tenant tenant{queue, handle, class_code, modulus_of_bits(world.bench, class_info(class_code).bits)};
  world.submit(queue, world.key_setup(KEY_MOD, class_code, handle,
                                      bn_to_be(tenant.modulus.get(), class_info(class_code).bytes)));
  return tenant;
}

Descriptor short_job(World& world, const Tenant& tenant) {
  Bn base = bn_random_below(world.bench.rng, tenant.modulus.get());
  Bn exponent = bn_word(0xB5);
  return modexp_job(world, tenant.class_code, tenant.handle, base.get(), exponent.get(), 8);
}

Match started_for(int queue) {
  return [queue](const WatchEvent& event) {
    return event.kind == EV_START && watch_job(event).queue == queue && watch_job(event).op == kJobModexp &&
           !watch_job(event).sys;
  };
}

bool is_expiry(const WatchEvent& event) { return event.kind == EV_EXPIRY; }

struct Aim {
  const char* name;
  uint64_t after_last;  // cycles from the final macro-instruction taken to the aimed expiry
  bool parks;           // the drain must park the final PMUL rather than issue it
};

}  // namespace

// A job of the largest class is displaced by an expiry placed after its final PMUL has entered the
// core's macro-instruction register, while a C256 job of another tenant waits eligible in the other
// bank of one of its segments. Early in the last MM the drain would have to wait for the MM and then
// the PMUL, so it parks the PMUL and the job runs again; half an MM later the drain issues it and
// the job ends from its bank. The waiting job's count and bound come from a_bounded_wait, and the
// worst case of the same drain is that of a job that became eligible at the expiry before.
WDW_TEST(top_bounded_wait_final_pmul) {
  World world(bench);
  world.start();
  fixed_timing(bench);
  Watch watch;
  watch.begin();
  Tenant large = add_tenant(world, 30, 0x51, 0, kLargest);
  Tenant small = add_tenant(world, 31, 0x52, 40, C256);
  for (const Tenant* tenant : {&large, &small}) expect_status(world.finish(tenant->queue), ST_OK);
  bench.write(reg::QUANTUM, 0xFFFFFF);
  watch.expect_present();

  // the large job alone, from its start to the final PMUL taken into the core's register
  size_t mark = watch.size();
  world.submit(large.queue, short_job(world, large));
  const size_t start = wait_event(bench, watch, mark, started_for(large.queue), 200000, "the first start");
  const int alone_slot = watch.events()[start].slot;
  const size_t last = wait_event(bench, watch, start, of_slot(EV_LAST_RISE, alone_slot), 600000, "the final PMUL");
  const uint64_t to_last = watch.events()[last].cycle - watch.events()[start].cycle;
  expect_status(world.finish(large.queue), ST_OK);
  std::printf("top_bounded_wait_final_pmul: alone, the final PMUL is taken %llu cycles after the start\n",
              static_cast<unsigned long long>(to_last));

  const uint64_t mm = mm_latency(kLargest);
  const uint32_t default_slice = bench.read(reg::SLICE);
  const Aim aims[] = {{"early", 16, true}, {"late", mm / 2, false}};
  for (const Aim& aim : aims) {
    const std::string label = std::string("top_bounded_wait_final_pmul ") + aim.name;
    const uint64_t swaps_before = read_counter(bench, stats::SWAPS);
    mark = watch.size();
    world.submit(large.queue, short_job(world, large));
    const size_t began = wait_event(bench, watch, mark, started_for(large.queue), 200000, label + " start");
    const int slot = watch.events()[began].slot;
    const uint64_t target = watch.events()[began].cycle + to_last + aim.after_last;

    // SLICE moves the expiry grid from the expiry after the write, and the slice before the aimed
    // expiry leaves the waiting job at least 20,000 cycles to load
    size_t expiry = wait_event(bench, watch, began, is_expiry, 20000, "an expiry");
    size_t following = wait_event(bench, watch, expiry + 1, is_expiry, 20000, "the next expiry");
    const uint64_t period = watch.events()[following].cycle - watch.events()[expiry].cycle;
    const int64_t extra = static_cast<int64_t>(period) - static_cast<int64_t>(default_slice);
    expiry = following;
    uint64_t slice = 0;
    while (true) {
      const uint64_t next = watch.events()[expiry].cycle + period;
      if (target < next + 20000) fail(label + ": the aimed expiry cannot be placed, the job is too short");
      if (target < next + period + 20000) {
        slice = target - next - static_cast<uint64_t>(extra);
        bench.write(reg::SLICE, static_cast<uint32_t>(slice));
        expiry = wait_event(bench, watch, expiry + 1, is_expiry, period + 100, "the expiry that takes the slice");
        expect(watch.events()[expiry].cycle == next, label + ": the expiry before the aimed one came at cycle " +
                                                         std::to_string(watch.events()[expiry].cycle));
        break;
      }
      expiry = wait_event(bench, watch, expiry + 1, is_expiry, period + 100, "the next expiry");
    }

    // the other tenant's job loads into the other bank and waits; SLICE stays until it has run
    const size_t loaded = watch.size();
    world.submit(small.queue, short_job(world, small));
    const size_t waiter = wait_event(bench, watch, loaded, started_for(small.queue), slice, label + " waiting start");
    const int waiter_slot = watch.events()[waiter].slot;
    const size_t hit = wait_event(bench, watch, expiry + 1, is_expiry, slice + 1000, "the aimed expiry");
    expect(watch.events()[hit].cycle == target, label + ": the aimed expiry came at cycle " +
                                                    std::to_string(watch.events()[hit].cycle) + ", not " +
                                                    std::to_string(target));
    const size_t ended =
        wait_event(bench, watch, hit, of_slot(EV_WAIT_END, waiter_slot), 20000, label + " end of the wait");
    bench.write(reg::SLICE, 0xFFFFFF);
    for (const Done& done : world.host.wait_all({large.queue, small.queue}, 2, 600000)) {
      world.check(done);
      expect_status(done, ST_OK);
    }
    bench.write(reg::SLICE, default_slice);

    // what the drain of the large job did with its final PMUL
    const std::vector<WatchEvent>& events = watch.events();
    const size_t taken = find_event(watch, began, of_slot(EV_LAST_RISE, slot));
    const bool taken_first = taken < events.size() && events[taken].cycle <= events[hit].cycle;
    const size_t fall = find_event(watch, hit, of_slot(EV_RUN_FALL, slot));
    const size_t issued = find_event(watch, hit, of_slot(EV_FINAL_DRAIN, slot));
    const size_t parked = find_event(watch, hit, of_slot(EV_FINAL_PARK, slot));
    const size_t drained = find_event(watch, fall, of_slot(EV_DRAIN_END, slot));
    const size_t retire = find_event(watch, hit, of_slot(EV_RETIRE, slot));
    const size_t resumed = find_event(watch, fall, of_slot(EV_RUN_RISE, slot));
    const size_t bound_event = find_event(watch, ended, of_slot(EV_WAIT_BOUND, waiter_slot));
    if (!(taken_first && fall < retire && drained < retire && bound_event < events.size())) {
      for (size_t i = began; i < events.size(); i++)
        if (events[i].slot == slot || events[i].slot == waiter_slot || i == hit)
          std::printf("%s: %s\n", label.c_str(), watch.describe(events[i]).c_str());
      fail(label + ": the monitors did not report the final PMUL, the departure and the drain of the large job");
    }

    const uint64_t wait = events[ended].value;
    const uint64_t bound = events[bound_event].value;
    const uint64_t after = events[ended].cycle - events[hit].cycle;
    const uint64_t worst = slice + after;
    const uint64_t allowed = wait_bound(static_cast<uint32_t>(slice), kLargest);
    const bool did_issue = issued < retire && (issued < resumed || resumed == events.size());
    const bool did_park = parked < retire && parked < drained;
    std::printf("%s: final PMUL taken at cycle %llu, expiry at %llu, %s %llu cycles into a drain of %llu cycles "
                "(L_MM %llu)\n",
                label.c_str(), static_cast<unsigned long long>(events[taken].cycle),
                static_cast<unsigned long long>(target), did_issue ? "issued" : did_park ? "parked" : "neither",
                static_cast<unsigned long long>((did_issue ? events[issued].value : did_park ? events[parked].value : 0) &
                                                0xFFFF),
                static_cast<unsigned long long>(events[drained].value), static_cast<unsigned long long>(mm));
    std::printf("%s: the waiting job ran %llu cycles after the expiry, waited %llu cycles against %llu of "
                "a_bounded_wait, and one eligible from the expiry before would have waited %llu against %llu\n",
                label.c_str(), static_cast<unsigned long long>(after), static_cast<unsigned long long>(wait),
                static_cast<unsigned long long>(bound), static_cast<unsigned long long>(worst),
                static_cast<unsigned long long>(allowed));

    // the bound first, then the path the drain took
    expect(wait <= bound, label + ": the waiting job waited over the bound of a_bounded_wait");
    expect(worst <= allowed, label + ": a job eligible from the expiry before would wait " + std::to_string(worst) +
                                 " cycles against a bound of " + std::to_string(allowed));
    const uint64_t swaps = read_counter(bench, stats::SWAPS) - swaps_before;
    if (aim.parks) {
      expect(did_park && !did_issue, label + ": the drain did not park the final PMUL");
      expect(resumed < retire, label + ": the large job did not run again for its final PMUL");
      expect(swaps == 1, label + ": SWAPS counted " + std::to_string(swaps) + " departures, not 1");
    } else {
      expect(did_issue && !did_park, label + ": the drain did not issue the final PMUL");
      expect((events[issued].value >> 16) == kOpcodePmul, label + ": the final macro-instruction is no PMUL");
      expect(resumed > retire, label + ": the large job ran again after its drain issued the final PMUL");
      expect(swaps == 0, label + ": SWAPS counted " + std::to_string(swaps) + " departures after the final PMUL");
    }
  }
  world.finish_test();
  print_cycles(bench, "top_bounded_wait_final_pmul");
}

}  // namespace wdw
