#include "watch.h"

#include "verilated.h"

namespace wdw {
namespace {

std::vector<WatchEvent>& event_log() {
  static std::vector<WatchEvent> events;
  return events;
}

const char* kind_name(int kind) {
  static const char* const names[] = {"start",  "run rise",        "run fall",  "MO_CHINV",  "MO_CHINV end",
                                      "retire", "expiry",          "DMA error", "admit",     "unfinished fall",
                                      "last rise", "done rise",    "alive",     "fault",     "result store"};
  static const char* const drain_names[] = {"final issued", "final parked", "drain end", "wait end", "wait bound"};
  if (kind >= EV_FINAL_DRAIN && kind <= EV_WAIT_BOUND) return drain_names[kind - EV_FINAL_DRAIN];
  static const char* const pair_names[] = {"pair store take", "pair store end", "stop rise"};
  if (kind >= EV_PAIR_TAKE && kind <= EV_STOP_RISE) return pair_names[kind - EV_PAIR_TAKE];
  return kind >= 0 && kind <= EV_STORE ? names[kind] : "unknown";
}

}  // namespace

const char* job_state_name(int state) {
  static const char* const names[] = {"admission", "loading", "running", "standby", "writing back"};
  return state >= 0 && state <= kStateWritingBack ? names[state] : "unknown";
}

const char* fault_source_name(int source) {
  static const char* const names[] = {"DMA error", "load range check", "reverse converter", "context done"};
  return source >= 0 && source <= kFoundDone ? names[source] : "unknown";
}

void Watch::begin() { first_ = event_log().size(); }

const std::vector<WatchEvent>& Watch::events() const { return event_log(); }

size_t Watch::size() const { return event_log().size(); }

void Watch::expect_present() const {
  if (event_log().size() == first_)
    fail("the monitors of dv/coverage/wdw_cover_watch.sv reported no event, so they are not in this build");
}

void apply_event(std::vector<SlotView>& slots, const WatchEvent& event) {
  if (event.slot < 0 || event.slot >= static_cast<int>(slots.size())) return;
  SlotView& slot = slots[event.slot];
  switch (event.kind) {
    case EV_START:
      slot = SlotView();
      slot.job = watch_job(event);
      slot.resident = true;
      break;
    case EV_RUN_RISE:
      slot.running = true;
      slot.ran = true;
      break;
    case EV_RUN_FALL:
      slot.running = false;
      break;
    case EV_CHINV_TAKE:
      slot.chinv = true;
      slot.chinv_taken = true;
      slot.chinv_cycle = event.cycle;
      break;
    case EV_CHINV_END:
      slot.chinv = false;
      break;
    case EV_RETIRE:
      slot.resident = false;
      slot.running = false;
      slot.chinv = false;
      slot.storing = false;
      break;
    case EV_STORE:
      slot.storing = true;
      break;
    default:
      break;
  }
}

std::vector<SlotView> Watch::replay(size_t upto) const {
  std::vector<SlotView> slots(8);
  for (size_t i = 0; i < upto && i < event_log().size(); i++) apply_event(slots, event_log()[i]);
  return slots;
}

std::string Watch::describe(const WatchEvent& event) const {
  return std::string(kind_name(event.kind)) + " of slot " + std::to_string(event.slot) + " at cycle " +
         std::to_string(event.cycle) + " value " + hex(event.value);
}

size_t find_event(const Watch& watch, size_t from, const Match& match) {
  const std::vector<WatchEvent>& events = watch.events();
  for (size_t i = from; i < events.size(); i++)
    if (match(events[i])) return i;
  return events.size();
}

size_t wait_event(Bench& bench, const Watch& watch, size_t from, const Match& match, uint64_t limit,
                  const std::string& what) {
  size_t found = find_event(watch, from, match);
  const uint64_t end = bench.cycle() + limit;
  while (found == watch.size()) {
    if (bench.cycle() >= end) fail("timeout waiting for " + what);
    const size_t seen = watch.size();
    bench.tick(1);
    found = find_event(watch, seen, match);
  }
  return found;
}

Match started_for(int queue, int op) {
  return [queue, op](const WatchEvent& event) {
    return event.kind == EV_START && watch_job(event).queue == queue && watch_job(event).op == op &&
           !watch_job(event).sys;
  };
}

Match of_slot(int kind, int slot) {
  return [kind, slot](const WatchEvent& event) { return event.kind == kind && event.slot == slot; };
}

Match pair_of_slot(int kind, int slot, int vec) {
  const Match slot_event = of_slot(kind, slot);
  return [slot_event, vec](const WatchEvent& event) { return slot_event(event) && pair_store(event).vec == vec; };
}

}  // namespace wdw

extern "C" void wdw_watch_event(int kind, int slot, int value) {
  const uint64_t cycle = Verilated::threadContextp() ? Verilated::threadContextp()->time() : 0;
  wdw::event_log().push_back(wdw::WatchEvent{cycle, kind, slot, static_cast<uint32_t>(value)});
}
