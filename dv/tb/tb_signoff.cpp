#include <algorithm>

#include "tb_directed.h"

namespace tb {

using namespace cvtm;

namespace {

const uint64_t kClean = kPteV | kPteR | kPteW | kPteA;

const Model::Instance *instance_of(const Harness &h, const Insn *i) {
  return i->model_id ? h.model->instance(i->model_id) : nullptr;
}

InsnPrediction predict_for(const Harness &h, const Context &ctx, const Insn &i) {
  return h.model->predict(ctx, i.store, i.fof, i.size, i.elems);
}

// record and every element against the model's prediction under ctx
void expect_predicted(Harness &h, const Insn *i, const Context &ctx, bool check_pa,
                      const std::string &what) {
  InsnPrediction p = predict_for(h, ctx, *i);
  expect_record(h, i, p.outcome, p.cause, p.idx, p.tval, what);
  for (size_t k = 0; k < i->elems.size(); ++k) {
    unsigned idx = i->elems[k].first;
    const ResultLane *l = h.element(i, idx);
    if (!l) {
      h.fail(what + ": element " + std::to_string(idx) + " never answered");
      continue;
    }
    bool faulted = p.outcome != Outcome::Complete && idx >= p.idx;
    if (!check_pa || faulted) continue;
    const ElementPrediction &e = p.elems[k];
    if (l->squash || l->pa != e.pa || l->psize != e.size)
      h.fail(what + ": element " + std::to_string(idx) +
             (l->squash ? " squashed" : " pa " + hexs(l->pa)) + ", model gives pa " + hexs(e.pa));
  }
}

// the element port accept cycle of element idx
uint64_t accepted_in(const Harness &h, const Insn *i, unsigned idx) {
  const Model::Instance *in = instance_of(h, i);
  if (!in) return UINT64_MAX;
  auto it = in->elems.find(idx);
  return it == in->elems.end() ? UINT64_MAX : it->second.accept_cycle;
}

// queue each action just before the tick of its cycle
void run_schedule(Harness &h, std::vector<std::pair<uint64_t, std::function<void()>>> steps) {
  uint64_t last = 0;
  for (const auto &s : steps) last = std::max(last, s.first);
  while (h.cycle <= last && !h.failed()) {
    for (const auto &s : steps)
      if (s.first == h.cycle) s.second();
    h.tick();
  }
}

Fence fence_form(int form, uint64_t va, uint16_t asid) {
  Fence f;
  f.rs1_nz = form & 2;
  f.va = va;
  f.rs2_nz = form & 1;
  f.asid = asid;
  return f;
}

// fence accepted while beats sit in E0, E1 and E2

bool fence_front_end(uint64_t seed) {
  bool pass = true;
  for (int split = 0; split < 2; ++split) {
    for (int form = 0; form < 4; ++form) {
      for (int offset = -1; offset <= 1; ++offset) {
        std::string run = std::string("fence_front_end ") +
                          (split ? "three gathers" : "one gather") + ", form " +
                          std::to_string(form) + ", offset " + std::to_string(offset);
        Harness h(seed + uint64_t(split * 12 + form * 3 + offset + 1), TB_HW_AD, "fence_front_end");
        Tables &t = h.tables;
        Space s = t.make_space(Mode::Sv39, 3);
        const uint64_t base = 0x400000;
        std::vector<uint64_t> page, leaf;
        for (int k = 0; k < 16; ++k) {
          page.push_back(base + uint64_t(k) * 0x1000);
          leaf.push_back(t.map(s, page[k], Size4K, 0x7100 + uint64_t(k), kRw));
        }
        set_context(h, ctx_of(s));

        // beat b covers pages 4b to 4b+3, of which the first two are in the TLBs
        wait_record(
            h, h.send(make_insn(false, {page[0], page[1], page[4], page[5], page[8], page[9]})));
        h.lat_min = 1;
        h.lat_max = 24;
        h.mem_random_order = true;

        // older gather whose leaf reads are held over the fence
        h.hold_addrs = {leaf[12], leaf[13], leaf[14], leaf[15]};
        auto *older = h.send(
            make_insn(false, {page[12] + 0x20, page[13] + 0x20, page[14] + 0x20, page[15] + 0x20}));
        h.run_until([&] { return h.outstanding() >= 4; }, 500);
        if (h.outstanding() < 4) h.fail(run + ": older walks not in flight");

        for (int k : {0, 2, 5, 7, 8, 10, 13}) t.map(s, page[k], Size4K, 0x7200 + uint64_t(k), kRw);

        // three beats, as one instruction or as three
        std::vector<Insn> sent(split ? 3 : 1);
        for (unsigned lane = 0; lane < 24; ++lane) {
          Insn &in = sent[split ? lane / 8 : 0];
          in.size = 3;
          unsigned idx = split ? lane % 8 : lane;
          in.elems.push_back({idx, page[(lane / 8) * 4 + (lane % 8) / 2] + 0x40 + 8 * (lane % 8)});
        }
        uint64_t va = form == 2 ? page[0] + 0x123 : page[8] + 0x456;
        Fence f = fence_form(form, va, 3);

        std::vector<const Insn *> beats;
        uint64_t start = h.cycle + 1;
        uint64_t fence_cycle = start + 2 + uint64_t(offset);
        uint64_t acks = h.fences_done;
        auto send_beats = [&] {
          for (const Insn &in : sent) beats.push_back(h.send(in));
        };
        auto send_fence = [&] { h.fence(f); };
        run_schedule(h, {{start, send_beats}, {fence_cycle, send_fence}});
        h.run_until([&] { return h.fences_done > acks; }, 400);
        if (h.fences_done == acks) h.fail(run + ": fence not acknowledged within 400 cycles");
        h.hold_addrs.clear();
        if (beats.empty()) {
          pass = finish(h, run) && pass;
          continue;
        }
        for (const Insn *i : beats) wait_record(h, i);
        wait_record(h, older);

        // the timing this run is for
        if (h.fence_accept_cycle != fence_cycle)
          h.fail(run + ": fence accepted in cycle " + std::to_string(h.fence_accept_cycle) +
                 ", planned " + std::to_string(fence_cycle));
        for (unsigned b = 0; b < 3; ++b) {
          uint64_t at = split ? accepted_in(h, beats[b], 0) : accepted_in(h, beats[0], b * 8);
          bool after_ack = at != UINT64_MAX && at > h.fence_ack_cycle;
          bool planned = start + b <= fence_cycle ? at == start + b : after_ack;
          if (!planned)
            h.fail(run + ": beat " + std::to_string(b) + " accepted in cycle " +
                   std::to_string(at));
        }
        expect_predicted(h, older, ctx_of(s), false, run + ", older gather");
        for (const Insn *i : beats)
          expect_predicted(h, i, ctx_of(s), false, run + ", beats around the fence");

        std::vector<uint64_t> all;
        for (uint64_t p : page) all.push_back(p + 0x88);
        Insn late = make_insn(false, all);
        late.per_beat = 4;
        auto *after = h.send(late);
        wait_record(h, after);
        expect_predicted(h, after, ctx_of(s), form < 2, run + ", gather after the ack");
        pass = finish(h, run) && pass;
      }
    }
  }
  return pass;
}

// a second fence offered while the first is in progress, with eight walks held in memory

bool fence_during_fence(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "fence_during_fence");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 5);
  set_context(h, ctx_of(s));
  const char *forms[] = {"x0, x0", "x0, asid", "va, x0", "va, asid"};
  const char *offers[] = {"in the mark cycle", "in the cycle after the mark",
                          "in the acknowledge cycle"};
  uint64_t worst = 0;
  int round = 0;

  for (int first = 0; first < 4; ++first) {
    for (int second = 0; second < 4; ++second) {
      for (int offer = 0; offer < 3 && !h.failed(); ++offer, ++round) {
        std::string run = std::string("first ") + forms[first] + ", second " + forms[second] +
                          " offered " + offers[offer];
        std::vector<uint64_t> vas;
        for (int k = 0; k < 8; ++k) {
          uint64_t va = 0x40000000ull + uint64_t(round * 8 + k) * 0x1000;
          t.map(s, va, Size4K, 0x90000 + uint64_t(round * 8 + k), kRw);
          vas.push_back(va + 0x48);
        }
        h.mem_hold = true;
        auto *walks = h.send(make_insn(false, vas));
        h.run_until([&] { return h.outstanding() >= 8; }, 1000);
        if (h.outstanding() < 8) h.fail(run + ": fewer than eight walks in flight");

        h.fence(fence_form(first, vas[first & 1], s.asid));
        if (!h.run_until([&] { return h.model->fence_pending(); }, 100))
          h.fail(run + ": first fence not taken within 100 cycles");
        uint64_t accepted = h.fence_accept_cycle;
        uint64_t acks = h.fences_done;

        // the second fence and a gather wait at their ports
        const Insn *gather = nullptr;
        uint64_t offered = 0, first_ack = 0, taken = 0, second_ack = 0;
        bool ready_early = false;
        for (int n = 0; n < 1000 && !h.failed() && !second_ack; ++n) {
          bool due = offer == 0 || (offer == 1 && h.cycle == accepted + 2) ||
                     (offer == 2 && h.fence_ack_due());
          if (!offered && due) {
            h.fence(fence_form(second, vas[2 + (second & 1)], s.asid));
            gather = h.send(make_insn(false, {vas[4] + 8, vas[5] + 8, vas[6] + 8}));
            offered = h.cycle;
          }
          h.tick();
          if (!first_ack && h.fence_ready_seen) ready_early = true;
          if (!first_ack && h.fences_done > acks) first_ack = h.fence_ack_cycle;
          if (offered && !taken && h.fence_accept_cycle != accepted) taken = h.fence_accept_cycle;
          if (h.fences_done > acks + 1) second_ack = h.fence_ack_cycle;
        }

        if (!first_ack || !taken || !second_ack) {
          h.fail(run + ": both fences not taken and acknowledged within 1000 cycles");
        } else {
          if (offered < accepted + 1 || offered > first_ack)
            h.fail(run + ": second fence offered in cycle " + std::to_string(offered) +
                   ", outside the first fence (" + std::to_string(accepted) + " to " +
                   std::to_string(first_ack) + ")");
          if (ready_early)
            h.fail(run + ": fence_ready_o high while the first fence is in progress");
          if (taken != first_ack + 1)
            h.fail(run + ": second fence taken in cycle " + std::to_string(taken) +
                   ", first acknowledged in cycle " + std::to_string(first_ack));
          uint64_t took_first = first_ack - accepted + 1, took_second = second_ack - taken + 1;
          if (took_first > 300 || took_second > 300)
            h.fail(run + ": acknowledged " + std::to_string(took_first) + " and " +
                   std::to_string(took_second) + " cycles after acceptance (required within 300)");
          worst = std::max({worst, took_first, took_second});
          std::printf(
              "%s: taken %llu cycles after the offer, acknowledged in %llu and %llu cycles\n",
              run.c_str(), static_cast<unsigned long long>(taken - offered),
              static_cast<unsigned long long>(took_first),
              static_cast<unsigned long long>(took_second));
        }

        h.mem_hold = false;
        wait_record(h, walks);
        if (gather) wait_record(h, gather);
      }
    }
  }
  std::printf("fence_during_fence: %d rounds, worst acknowledge %llu cycles after acceptance\n",
              round, static_cast<unsigned long long>(worst));
  return finish(h, "fence_during_fence");
}

// context write in the cycles around a first beat

bool context_first_beat(uint64_t seed) {
  bool pass = true;
  // offsets -3 to 2 place the write around the first beats, and the last run holds the
  // first beat at the port behind a fence while the write lands
  for (int offset = -3; offset <= 3; ++offset) {
    bool held_by_fence = offset == 3;
    std::string run = held_by_fence ? "context_first_beat, beat held by a fence"
                                    : "context_first_beat offset " + std::to_string(offset);
    Harness h(seed + uint64_t(offset + 3), TB_HW_AD, "context_first_beat");
    Tables &t = h.tables;
    Space a = t.make_space(Mode::Sv39, 1);
    Space b = t.make_space(Mode::Sv39, 2);
    const uint64_t base = 0x500000;
    std::vector<uint64_t> page;
    for (int k = 0; k < 9; ++k) {
      page.push_back(base + uint64_t(k) * 0x1000);
      t.map(a, page[k], Size4K, 0x7400 + uint64_t(k), kRw);
      t.map(b, page[k], Size4K, 0x7500 + uint64_t(k), kRw);
    }
    Context old_ctx = ctx_of(a), new_ctx = ctx_of(b);

    // both address spaces hold entries in the TLBs
    set_context(h, new_ctx);
    wait_record(h, h.send(make_insn(false, {page[4], page[5], page[6], page[7]})));
    set_context(h, old_ctx);
    wait_record(h, h.send(make_insn(false, {page[0], page[1], page[2], page[3]})));
    h.lat_min = 1;
    h.lat_max = 24;
    h.mem_random_order = true;

    // an older gather keeps the old generation busy
    h.hold_addrs = {t.pte_addr(a, page[8], 0)};
    auto *older = h.send(make_insn(false, {page[8] + 0x30}));
    h.run_until([&] { return h.outstanding() > 0; }, 500);

    // two beats of one gather, then three beats of one scatter
    Insn gather, scatter;
    gather.size = scatter.size = 3;
    scatter.store = true;
    for (unsigned lane = 0; lane < 16; ++lane)
      gather.elems.push_back({lane, page[(lane / 8) * 4 + (lane % 8) / 2] + 8 * lane});
    const int scatter_pages[3][4] = {{0, 1, 4, 5}, {2, 3, 6, 7}, {0, 3, 5, 6}};
    for (unsigned lane = 0; lane < 24; ++lane)
      scatter.elems.push_back(
          {lane, page[scatter_pages[lane / 8][(lane % 8) / 2]] + 0x200 + 8 * lane});

    const Insn *first = nullptr, *second = nullptr;
    uint64_t start = h.cycle + 4;
    uint64_t ctx_cycle = held_by_fence ? start + 1 : start + 2 + uint64_t(offset);
    uint64_t writes = h.ctx_writes;
    auto send_beats = [&] {
      first = h.send(gather);
      second = h.send(scatter);
    };
    auto send_context = [&] { h.context(new_ctx); };
    auto send_fence = [&] { h.fence(fence_form(2, 0x5f0000, 0)); };
    if (held_by_fence)
      run_schedule(h, {{start - 1, send_fence}, {start, send_beats}, {ctx_cycle, send_context}});
    else
      run_schedule(h, {{start, send_beats}, {ctx_cycle, send_context}});
    h.run_until([&] { return h.ctx_writes > writes; }, 50);
    if (!first || !second) {
      pass = finish(h, run) && pass;
      continue;
    }

    h.hold_addrs.clear();
    wait_record(h, second);
    wait_record(h, older);

    // the timing this run is for
    if (h.ctx_writes == writes || h.ctx_accept_cycle != ctx_cycle)
      h.fail(run + ": context write accepted in cycle " + std::to_string(h.ctx_accept_cycle) +
             ", planned " + std::to_string(ctx_cycle));
    if (held_by_fence) {
      if (h.fence_accept_cycle != start - 1 || first->first_cycle <= h.fence_ack_cycle)
        h.fail(run + ": fence accepted in cycle " + std::to_string(h.fence_accept_cycle) +
               " and first beat in cycle " + std::to_string(first->first_cycle) +
               ", planned a fence in cycle " + std::to_string(start - 1) +
               " and the beat after its acknowledge");
    } else if (first->first_cycle != start || second->first_cycle != start + 2) {
      h.fail(run + ": first beats in cycles " + std::to_string(first->first_cycle) + " and " +
             std::to_string(second->first_cycle) + ", planned " + std::to_string(start) + " and " +
             std::to_string(start + 2));
    }

    expect_predicted(h, older, old_ctx, true, run + ", older gather");

    // a first beat binds to the new generation only after the write's own cycle
    for (const Insn *i : {first, second}) {
      bool bound_new = i->first_cycle > h.ctx_accept_cycle;
      const Context &want = bound_new ? new_ctx : old_ctx;
      std::string what = run + (i == first ? ", gather" : ", scatter") + " bound to asid " +
                         std::to_string(want.asid);
      const Model::Instance *in = instance_of(h, i);
      if (in && (in->ctx.asid != want.asid || in->ctx.root != want.root))
        h.fail(what + ": the model bound it to asid " + std::to_string(in->ctx.asid));
      expect_predicted(h, i, want, true, what);
    }

    auto *late = h.send(make_insn(false, {page[0] + 0x18, page[4] + 0x18, page[8] + 0x18}));
    wait_record(h, late);
    expect_predicted(h, late, new_ctx, true, run + ", gather after the write");
    pass = finish(h, run) && pass;
  }
  return pass;
}

// asid bits above the configured width at the context and fence ports

bool asid_aliases(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "asid_width_ports, aliases");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 0x1234);
  const uint64_t base = 0x600000, global = 0x640000;
  std::vector<uint64_t> page;
  for (int k = 0; k < 4; ++k) {
    page.push_back(base + uint64_t(k) * 0x1000);
    t.map(s, page[k], Size4K, 0x7600 + uint64_t(k), kRw);
  }
  t.map(s, global, Size4K, 0x7610, kRw | kPteG);

  // one address space under two asid values that agree in the low bits
  Context high = ctx_of(s);
  Context low = high;
  low.asid = 0x0034;
  auto same = [&](uint16_t x, uint16_t y) {
    return h.model->port_asid(x) == h.model->port_asid(y);
  };
  std::printf("asid width %u: 0x1234 and 0x0034 %s\n", h.model->options().asid_width,
              same(high.asid, low.asid) ? "name one address space" : "are distinct");

  // the steps build on each other, so the first failure ends the sequence
  Context cur;
  auto walks = [&](const std::vector<uint64_t> &vas, bool expect_walk, const std::string &what) {
    if (h.failed()) return;
    uint64_t before = h.mem_reads + h.mem_cas;
    auto *i = h.send(make_insn(false, vas));
    wait_record(h, i);
    if (h.record(i)) expect_predicted(h, i, cur, false, what);
    uint64_t n = h.mem_reads + h.mem_cas - before;
    if ((n != 0) != expect_walk)
      h.fail(what + ": " + std::to_string(n) + " memory requests, expected " +
             (expect_walk ? "a walk" : "none"));
  };
  auto use = [&](const Context &c) {
    if (h.failed()) return;
    set_context(h, c);
    cur = c;
  };
  auto fence = [&](const Fence &f) {
    if (!h.failed()) do_fence(h, f);
  };
  auto offset = [&](uint64_t off) {
    std::vector<uint64_t> v;
    for (uint64_t p : page) v.push_back(p + off);
    return v;
  };

  use(high);
  walks(offset(0x10), true, "first gather under 0x1234");
  walks({global + 0x10}, true, "first gather of the global page");
  use(low);
  walks(offset(0x18), !same(high.asid, low.asid), "gather under 0x0034 after 0x1234");
  walks({global + 0x18}, false, "global page under 0x0034");

  // asid fence 0xab34, with page 0 moved
  t.map(s, page[0], Size4K, 0x7700, kRw);
  Fence f = fence_form(1, 0, 0xab34);
  fence(f);
  walks(offset(0x20), same(f.asid, low.asid), "gather under 0x0034 after fence x0, 0xab34");
  walks({global + 0x20}, false, "global page after fence x0, 0xab34");
  use(high);
  walks(offset(0x28), false, "gather under 0x1234 after the fence");

  // va and asid fence 0x5634 on page 1, with page 1 moved
  t.map(s, page[1], Size4K, 0x7701, kRw);
  f = fence_form(3, page[1] + 0x800, 0x5634);
  fence(f);
  walks({page[1] + 0x30}, same(f.asid, high.asid), "page 1 after fence va, 0x5634");
  walks({page[0] + 0x30, page[2] + 0x30, page[3] + 0x30}, false,
        "other pages after fence va, 0x5634");

  // low bits differ, nothing is covered
  f = fence_form(1, 0, 0x1235);
  fence(f);
  walks(offset(0x38), same(f.asid, high.asid), "gather after fence x0, 0x1235");

  // the other alias while 0x0034 is current, then the exact value
  use(low);
  t.map(s, page[2], Size4K, 0x7702, kRw);
  f = fence_form(1, 0, 0x1234);
  fence(f);
  walks(offset(0x40), same(f.asid, low.asid), "gather under 0x0034 after fence x0, 0x1234");
  f = fence_form(1, 0, 0x0034);
  fence(f);
  walks(offset(0x48), true, "gather under 0x0034 after fence x0, 0x0034");
  return finish(h, "asid_width_ports, aliases");
}

// two roots under asid values that agree in the low bits, so the older generation must
// match nothing when they name one asid
bool asid_two_roots(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "asid_width_ports, two roots");
  Tables &t = h.tables;
  Space high = t.make_space(Mode::Sv39, 0x1234);
  Space low = t.make_space(Mode::Sv39, 0x0034);
  const uint64_t q = 0x700000, other = 0x710000;
  uint64_t held = t.map(high, q, Size4K, 0x7a00, kRw);
  t.map(low, q, Size4K, 0x7b00, kRw);
  std::printf("asid width %u: 0x1234 and 0x0034 %s\n", h.model->options().asid_width,
              h.model->port_asid(high.asid) == h.model->port_asid(low.asid)
                  ? "are one asid with two roots"
                  : "are distinct");

  // the older gather's walk waits on its leaf while the new context fills the same page,
  // after the fence that software owes a reused asid
  set_context(h, ctx_of(high));
  h.hold_addrs = {held};
  auto *older = h.send(make_insn(false, {q + 0x10}));
  h.run(100);
  set_context(h, ctx_of(low), 50);
  do_fence(h, Fence());
  h.run(100);
  uint64_t reads = h.mem_reads;
  auto *younger = h.send(make_insn(false, {q + 0x20}));
  h.run(200);
  if (h.mem_reads - reads < 3) h.fail("younger gather did not walk its three levels");

  // a fence on another page restarts the older walk and leaves the new fill in place
  do_fence(h, fence_form(2, other, 0));
  h.hold_addrs.clear();
  wait_record(h, younger);
  expect_predicted(h, older, ctx_of(high), true, "older gather restarted after the fill");
  expect_predicted(h, younger, ctx_of(low), true, "gather under the new root");
  auto *late = h.send(make_insn(false, {q + 0x30}));
  wait_record(h, late);
  expect_predicted(h, late, ctx_of(low), true, "gather under the new root after the fence");
  return finish(h, "asid_width_ports, two roots");
}

bool asid_width_ports(uint64_t seed) {
  bool aliases = asid_aliases(seed);
  bool two_roots = asid_two_roots(seed + 1);
  return aliases && two_roots;
}

// a store that walked to a clean page, evicted from the vector TLB after its D update

bool store_walk_count_cold(uint64_t seed) {
  bool pass = true;
  for (int variant = 0; variant < 2; ++variant) {
    std::string run = variant ? "store_walk_count_cold, store behind an older gather"
                              : "store_walk_count_cold, store above a waiting lane";
    Harness h(seed + uint64_t(variant), TB_HW_AD, "store_walk_count_cold");
    Tables &t = h.tables;
    Space s = t.make_space(Mode::Sv39, 1);
    Context ctx = ctx_of(s);

    // the clean page sits in shared TLB set 0x00, the held page in 0x80 and the evicting
    // pages in 0x10 to 0x57. Fills take invalid vector TLB entries before the pseudo-LRU
    // victim, so the empty entries and then 32 more must be filled.
    const uint64_t clean = 0x100000, held = 0x180000;
    uint64_t clean_leaf = t.map(s, clean, Size4K, 0x7800, kClean);
    uint64_t held_leaf = t.map(s, held, Size4K, 0x7810, kRw);
    std::vector<uint64_t> others;
    for (int k = 0; k < 72; ++k) {
      uint64_t va = 0x310000 + uint64_t(k) * 0x1000;
      t.map(s, va, Size4K, 0x7900 + uint64_t(k), kRw);
      others.push_back(va + 0x8);
    }
    set_context(h, ctx);

    auto latency = [&](const Insn *i) {
      const Model::Instance *in = instance_of(h, i);
      return in && in->closed ? in->record_cycle - in->first_cycle : 0;
    };
    auto requests = [&] { return h.mem_reads + h.mem_cas; };

    // the store's walk returns D clear without a grant, then walks again to set D
    h.hold_addrs = {held_leaf};
    const Insn *first;
    if (variant == 0) {
      first = h.send(make_insn(true, {held + 0x10, clean + 0x10}));
    } else {
      h.send(make_insn(false, {held + 0x10}));
      first = h.send(make_insn(true, {clean + 0x10}));
    }
    h.run(150);
    h.hold_addrs.clear();
    wait_record(h, first);
    expect_predicted(h, first, ctx, true, run);
    expect_bits(h, clean_leaf, kPteD, true, run);

    uint64_t before = requests();
    auto *resident = h.send(make_insn(true, {clean + 0x20}));
    wait_record(h, resident);
    expect_predicted(h, resident, ctx, true, run + ", store while resident");
    if (requests() != before) h.fail(run + ": store while resident walked");

    auto *evict = h.send(make_insn(false, others));
    wait_record(h, evict);
    expect_predicted(h, evict, ctx, true, run + ", evicting gather");

    before = requests();
    auto *next = h.send(make_insn(true, {clean + 0x28}));
    wait_record(h, next);
    expect_predicted(h, next, ctx, true, run + ", store after the eviction");
    uint64_t walked = requests() - before;
    std::printf(
        "%s: store while resident %llu cycles, after the eviction %llu cycles and %llu "
        "memory requests\n",
        run.c_str(), (unsigned long long)latency(resident), (unsigned long long)latency(next),
        (unsigned long long)walked);
    if (walked)
      h.fail(run + ": store after the eviction walked again (" + std::to_string(walked) +
             " memory requests)");
    else if (latency(next) <= latency(resident))
      h.fail(run +
             ": store after the eviction was no slower than a vector TLB hit, so the page "
             "was not shown to be evicted");
    pass = finish(h, run) && pass;
  }
  return pass;
}

}  // namespace

Register r_ffe("fence_front_end", "fence accepted while beats sit in E0, E1 and E2, every form",
               fence_front_end);
Register r_fdf("fence_during_fence",
               "second fence offered while the first is in progress, every form",
               fence_during_fence);
Register r_cfb("context_first_beat", "context write in the cycles around a first beat",
               context_first_beat);
Register r_awp("asid_width_ports", "asid bits above the configured width at the ports",
               asid_width_ports);
#if TB_HW_AD
Register r_swcc("store_walk_count_cold",
                "no walk for a store after a walked D update and an eviction",
                store_walk_count_cold);
#endif

}  // namespace tb
