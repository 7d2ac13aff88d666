// Host channel-window writes against the scheduler's settings read, with the stream paused at exact samples
#include <algorithm>
#include <map>
#include <memory>

#include "loops.h"

namespace {

using msl::model::EpochRecord;
using msl::model::kSamplesPerBlock;
using tb::hex;

uint32_t track_word(uint32_t spacing, uint32_t milliseconds, uint32_t profile) {
  return spacing << MSL_CH_TRACK_SPACING_SHIFT | (milliseconds - 1) << MSL_CH_TRACK_INT_LEN_SHIFT |
         profile << MSL_CH_TRACK_PROFILE_SHIFT;
}

uint32_t at_epoch(uint32_t value, uint32_t epoch) {
  return value | msl::model::kTrackAtEpoch | (epoch & 0xFFFF) << msl::model::kTrackApplyEpochShift;
}

// Profiles 0 to 3 for windows of 1, 2, 5 and 20 ms
msl::model::LoopRegisters window_profiles() {
  tests::LoopGains one;
  one.kf = 12.0;
  one.handoff_start_ms = 20;
  one.count = 10;
  tests::LoopGains two = one;
  two.k2 = 0.256;
  two.kf = 6.0;
  two.count = 8;
  tests::LoopGains five;
  five.k2 = 0.64;
  five.kf = 3.0;
  five.handoff_start_ms = 20;
  five.count = 6;
  five.cn0_shift = 1;
  tests::LoopGains twenty = five;
  twenty.kd = 1.0;
  twenty.k1 = 2.12;
  twenty.k2 = 0.28;
  twenty.kf = 2.0;
  twenty.count = 3;
  twenty.cn0_shift = 0;
  msl::model::LoopRegisters registers;
  registers.profiles = {one.profile(), two.profile(), five.profile(), twenty.profile()};
  return registers;
}

uint32_t profile_for(uint32_t milliseconds) {
  if (milliseconds >= 20) return 3;
  if (milliseconds >= 5) return 2;
  return milliseconds >= 2 ? 1 : 0;
}

constexpr size_t kNone = SIZE_MAX;

enum class Kind { kTrack, kTimedTrack, kStart, kRestart };

// One host request, fired once the pins have taken `sample` samples and `delay` further core cycles have passed,
// with the samples flowing
struct Request {
  Kind kind = Kind::kTrack;
  size_t run = 0;
  uint64_t sample = 0;
  uint64_t delay = 0;
  uint32_t value = 0;           // CH_TRACK bits 9:0
  uint32_t epochs_ahead = 4;    // kTimedTrack: APPLY_EPOCH after the last boundary before the request
  size_t stopped = kNone;       // kRestart: the run stopped first, on the same channel
  int satellite = 0;            // kStart, kRestart: the satellite the new run aims at
  uint64_t behind = 0;          // kStart, kRestart: start block this many blocks behind the writer, or 3 ahead at 0

  uint64_t issue_block = 0;     // pins' block when the request went out
  uint64_t answer_block = 0;    // writer's block after the response
  uint32_t written = 0;         // CH_TRACK as written
  size_t records_before = 0;    // records of the run on the ring when it went out
};

struct Outcome {
  size_t run;
  uint64_t block;
  uint32_t value;
};

// Channel runs, host requests with free outcomes, and the model rerun with the outcome the records show
class RaceBench {
 public:
  RaceBench(tb::Env& env) : env_(env), tb_(env.tb) {}

  msl::synth::Config synth;
  size_t samples = 0;
  std::vector<tb::ChannelSetup> runs;
  std::vector<bool> started_later;
  std::vector<Request> requests;  // in sample order
  msl::model::LoopRegisters loops;
  double gap = 0.0;

  void run();

 private:
  msl::model::Scenario scenario(const std::vector<Outcome>& outcomes) const;
  msl::model::ChannelResult rerun(const msl::model::Scenario& scenario, size_t run) const;
  size_t agreement(size_t run, const std::vector<Outcome>& outcomes) const;
  void fire(Request& request);
  void resolve();
  void compare();
  void poll() { ring_->poll(); }

  tb::Env& env_;
  tb::Tb& tb_;
  std::vector<msl::model::PinSample> pins_;
  std::vector<msl::model::RingWord> words_;
  std::unique_ptr<tb::RingReader> ring_;
  std::vector<std::vector<msl::model::RecordImage>> images_;  // per run, in ring order
  std::vector<uint32_t> generation_;
  std::vector<bool> stopped_;
  std::vector<bool> started_;
  std::vector<uint32_t> last_track_;  // per channel, bits 9:0 of the last CH_TRACK write
  std::map<int, uint32_t> pending_epoch_;  // per channel, APPLY_EPOCH of the last timed write
  std::vector<Outcome> outcomes_;
  uint64_t reads_ = 0;
};

msl::model::Scenario RaceBench::scenario(const std::vector<Outcome>& outcomes) const {
  msl::model::Scenario result;
  result.global.fe_cfg = MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK;
  result.global.fe_rate_k = msl::model::fe_rate_k_from_rate(synth.sample_rate_hz);
  for (size_t run = 0; run < runs.size(); run++) {
    result.runs.push_back(env_.channel_run(runs[run]));
    result.runs.back().stopped_anywhere = run < stopped_.size() && stopped_[run];
  }
  for (const Outcome& outcome : outcomes) result.runs[outcome.run].track_writes.push_back({outcome.block, outcome.value});
  for (msl::model::ChannelRun& run : result.runs)
    std::stable_sort(run.track_writes.begin(), run.track_writes.end(),
                     [](const msl::model::TrackWrite& a, const msl::model::TrackWrite& b) { return a.block < b.block; });
  return result;
}

msl::model::ChannelResult RaceBench::rerun(const msl::model::Scenario& base, size_t run) const {
  msl::model::Scenario scenario = base;
  msl::model::FixedLoops fixed(loops, scenario.global.fe_rate_k);
  scenario.loop = fixed.hook();
  msl::model::SampleStore store(words_);
  return msl::model::run_channel(scenario, static_cast<int>(run), store, generation_[run]);
}

// Last prompt boundary of a run before a sample, from its start phase and start increment
int64_t epoch_at(const tb::ChannelSetup& setup, double rate, uint64_t sample) {
  uint64_t start = setup.start_block * kSamplesPerBlock;
  if (sample <= start) return -1;
  unsigned __int128 increment = msl::model::code_inc_from_freq(setup.code_freq, msl::model::fe_rate_k_from_rate(rate));
  unsigned __int128 phase = (static_cast<unsigned __int128>(setup.code_chip) << 32 | setup.code_frac) +
                            increment * (sample - start);
  return static_cast<int64_t>(phase / (static_cast<unsigned __int128>(1023) << 32));
}

void RaceBench::fire(Request& request) {
  int channel = runs[request.run].channel;
  request.issue_block = env_.fe.taken() / kSamplesPerBlock;
  request.records_before = images_[request.run].size();
  switch (request.kind) {
    case Kind::kTrack:
    case Kind::kTimedTrack: {
      request.written = request.value;
      if (request.kind == Kind::kTimedTrack) {
        int64_t last = epoch_at(runs[request.run], synth.sample_rate_hz, env_.fe.taken());
        request.written = at_epoch(request.value, static_cast<uint32_t>(last + request.epochs_ahead));
      }
      env_.axil.write_ok(MSL_CH_TRACK(channel), request.written);
      request.answer_block = env_.sample_index() / kSamplesPerBlock;

      // A timed write before the one pending is in force would replace it at a time the model cannot know
      if (request.kind == Kind::kTimedTrack) {
        uint32_t acknowledged = env_.axil.read_ok(MSL_CH_EPOCH(channel)) & MSL_CH_EPOCH_MASK;
        auto pending = pending_epoch_.find(channel);
        if (pending != pending_epoch_.end() && ((acknowledged - pending->second) & 0xFFFF) >= 0x8000)
          tb_.fail("test fault: timed CH_TRACK on channel " + std::to_string(channel) + " written with CH_EPOCH at " +
                   std::to_string(acknowledged) + ", before epoch " + std::to_string(pending->second) +
                   " of the one before");
        pending_epoch_[channel] = request.written >> 16;
      }
      uint32_t seen = env_.axil.read_ok(MSL_CH_TRACK(channel));
      tb_.check(seen == request.value, "channel " + std::to_string(channel) + " CH_TRACK reads " + hex(seen) +
                                           " right after writing " + hex(request.written));
      last_track_[channel] = request.value;
      if (request.kind == Kind::kTimedTrack) {
        if (tb_.options().verbose)
          std::printf("channel %d timed CH_TRACK %s for epoch %u answered in block %llu\n", channel,
                      hex(request.value).c_str(), request.written >> 16,
                      static_cast<unsigned long long>(request.answer_block));
      }
      break;
    }
    case Kind::kRestart: {
      int stopped_channel = runs[request.stopped].channel;
      env_.stop_channel(stopped_channel);
      uint64_t end = tb_.core_cycles() + 40000;
      while ((env_.channel_status(stopped_channel) & MSL_CH_STATUS_STATE_MASK) != MSL_CH_STATE_IDLE) {
        if (tb_.core_cycles() > end) tb_.fail("channel " + std::to_string(stopped_channel) + " never idle after its stop");
      }
      tb_.run_core_cycles(request.delay);
      [[fallthrough]];
    }
    case Kind::kStart: {
      uint64_t writer = env_.sample_index() / kSamplesPerBlock;
      uint64_t block = request.behind ? writer - request.behind : writer + 3;
      tb::ChannelSetup setup = tests::channel_for(channel, synth, synth.satellites[request.satellite], block,
                                                  runs[request.run].track);
      setup.open_loop = runs[request.run].open_loop;
      runs[request.run] = setup;
      uint32_t status = env_.start_channel(setup);
      tb_.check((status & (MSL_CH_STATUS_STATE_MASK | MSL_CH_STATUS_REFUSED_MASK)) == MSL_CH_STATE_ACTIVE,
                "start of channel " + std::to_string(channel) + " gave CH_STATUS " + hex(status));
      generation_[request.run] = (status & MSL_CH_STATUS_GEN_MASK) >> MSL_CH_STATUS_GEN_SHIFT;
      started_[request.run] = true;
      last_track_[channel] = setup.track & MSL_CH_TRACK_MASK;
      pending_epoch_.erase(channel);
      request.answer_block = block;
      break;
    }
  }

  // A read returns the latest value written, whatever the traffic
  int other = runs[(request.run + 1 + reads_++ % runs.size()) % runs.size()].channel;
  uint32_t seen = env_.axil.read_ok(MSL_CH_TRACK(other));
  tb_.check(seen == last_track_[other], "channel " + std::to_string(other) + " CH_TRACK reads " + hex(seen) +
                                            ", last written " + hex(last_track_[other]));
}

size_t RaceBench::agreement(size_t run, const std::vector<Outcome>& outcomes) const {
  msl::model::ChannelResult result = rerun(scenario(outcomes), run);
  const std::vector<msl::model::RecordImage>& seen = images_[run];
  size_t index = 0;
  while (index < seen.size() && index < result.records.size() &&
         msl::model::encode_epoch_record(result.records[index]) == seen[index])
    index++;
  return index;
}

// Each write in turn goes into the model at the block whose start read takes it. A plain write is placed by the
// first record that shows its setting, in that boundary's block. With record n on the ring before the write, the
// block holding boundary n + 1 had started, so the change comes at n + 2 at the earliest, and at the latest at the
// first boundary in a block still incomplete at the response. When no record shows the setting (the run stopped
// first, or the change reaches only the late tap of the last record), and for a timed write, every block from two
// before the write to the response is tried and the earliest that agrees longest with the records is kept.
void RaceBench::resolve() {
  for (const Request& request : requests) {
    if (request.kind != Kind::kTrack && request.kind != Kind::kTimedTrack) continue;
    size_t run = request.run;
    std::string where = "channel " + std::to_string(runs[run].channel) + " CH_TRACK " + hex(request.written) +
                        " written in block " + std::to_string(request.issue_block);
    msl::model::ChannelResult current = rerun(scenario(outcomes_), run);
    const std::vector<msl::model::RecordImage>& seen = images_[run];
    size_t index = agreement(run, outcomes_);

    // Candidate blocks, tried when the records do not place the write
    auto best_block = [&](uint64_t first, uint64_t last, size_t* agreed) {
      uint64_t best = last;
      *agreed = 0;
      for (uint64_t block = first; block <= last; block++) {
        std::vector<Outcome> trial = outcomes_;
        trial.push_back({run, block, request.written});
        size_t count = agreement(run, trial);
        if (count > *agreed) {
          *agreed = count;
          best = block;
        }
      }
      return best;
    };
    uint64_t first = request.issue_block >= 2 ? request.issue_block - 2 : 0;

    if (request.kind == Kind::kTimedTrack) {
      size_t agreed = 0;
      uint64_t block = best_block(first, request.answer_block, &agreed);
      size_t at_response = agreement(run, [&] {
        std::vector<Outcome> trial = outcomes_;
        trial.push_back({run, request.answer_block, request.written});
        return trial;
      }());
      tb_.check(at_response == agreed,
                where + ": the records agree with the write in block " + std::to_string(block) + " for " +
                    std::to_string(agreed) + " records, in block " + std::to_string(request.answer_block) +
                    " (the response) for " + std::to_string(at_response) + ", so a timed write depends on its block");
      outcomes_.push_back({run, block, request.written});
      continue;
    }

    size_t change = kNone;
    for (size_t look = index; look < seen.size(); look++) {
      if (tb::record_bits(seen[look], 4, 0, 10) == request.value) {
        change = look;
        break;
      }
    }
    size_t latest = kNone;
    size_t earliest = request.records_before ? request.records_before + 1 : 0;
    for (size_t look = 0; look < current.records.size() && latest == kNone; look++)
      if (current.records[look].boundary_sample >= request.answer_block * kSamplesPerBlock) latest = look;
    if (change == kNone || change >= current.records.size()) {
      size_t agreed = 0;
      uint64_t last = latest == kNone ? request.answer_block : current.records[latest].boundary_sample / kSamplesPerBlock;
      uint64_t block = best_block(first, last, &agreed);
      std::printf("%s: no record shows the setting, the model agrees longest (%zu of %zu records) with it in block %llu\n",
                  where.c_str(), agreed, seen.size(), static_cast<unsigned long long>(block));
      tb_.check(agreed > index || index == seen.size(),
                where + ": no record takes the setting, and no block for it fits the records");
      outcomes_.push_back({run, block, request.value});
      continue;
    }
    const EpochRecord& boundary = current.records[change];
    uint64_t block = boundary.boundary_sample / kSamplesPerBlock;
    tb_.check(change <= latest && change >= earliest,
              where + ", answered in block " + std::to_string(request.answer_block) + ": taken at epoch " +
                  std::to_string(boundary.epoch) + " in block " + std::to_string(block) + ", outside records " +
                  std::to_string(earliest) + " to " + std::to_string(latest));
    if (tb_.options().verbose)
      std::printf("%s: taken at epoch %u in block %llu, writer in block %llu at the response\n", where.c_str(),
                  boundary.epoch, static_cast<unsigned long long>(block),
                  static_cast<unsigned long long>(request.answer_block));
    outcomes_.push_back({run, block, request.value});
  }
}

void RaceBench::compare() {
  msl::model::Scenario final_scenario = scenario(outcomes_);
  msl::model::FixedLoops fixed(loops, final_scenario.global.fe_rate_k);
  final_scenario.loop = fixed.hook();
  msl::model::Result result = msl::model::run(final_scenario, pins_);
  uint64_t complete = (pins_.size() - 64) / kSamplesPerBlock * kSamplesPerBlock;
  size_t compared = 0;
  for (size_t run = 0; run < runs.size(); run++) {
    const msl::model::ChannelResult& channel = result.channels[run];
    std::string where = "channel " + std::to_string(runs[run].channel) + " run " + std::to_string(run);
    tb_.check(channel.generation == generation_[run], where + ": generation " + std::to_string(generation_[run]) +
                                                          ", the model gives " + std::to_string(channel.generation));
    const std::vector<msl::model::RecordImage>& seen = images_[run];
    size_t required = 0;
    for (const EpochRecord& record : channel.records) required += record.post_sample + kSamplesPerBlock <= complete;
    if (stopped_[run]) required = 0;
    tb_.check(seen.size() >= required && seen.size() <= channel.records.size(),
              where + ": " + std::to_string(seen.size()) + " records, the model gives " + std::to_string(required) +
                  " required of " + std::to_string(channel.records.size()));
    for (size_t index = 0; index < seen.size() && index < channel.records.size(); index++) {
      compared++;
      if (!tb::compare_record(tb_, tb::kEpochFields, msl::model::encode_epoch_record(channel.records[index]), seen[index],
                              where + " record " + std::to_string(index))) {
        EpochRecord decoded;
        msl::model::decode_epoch_record(seen[index], &decoded);
        std::printf("model:  %s\ndesign: %s\n", msl::model::describe(channel.records[index]).c_str(),
                    msl::model::describe(decoded).c_str());
        tb_.error(where + ": differs from the model from record " + std::to_string(index) + " on");
        break;
      }
    }
  }
  std::printf("%zu records compared over %zu runs, %zu settings placed by the records\n", compared, runs.size(),
              outcomes_.size());
}

void RaceBench::run() {
  pins_ = tb::pins_from(msl::synth::synthesize(synth, samples));
  msl::model::FrontEnd front_end(scenario({}).global);
  front_end.push(pins_.data(), pins_.size());
  words_ = front_end.words();
  started_later.resize(runs.size(), false);
  for (const Request& request : requests)
    if (request.kind == Kind::kStart || request.kind == Kind::kRestart) started_later[request.run] = true;
  stopped_.assign(runs.size(), false);
  started_.assign(runs.size(), false);
  generation_.assign(runs.size(), 1);
  images_.assign(runs.size(), {});
  last_track_.assign(msl::model::kChannels, 0);
  for (const Request& request : requests)
    if (request.kind == Kind::kRestart) stopped_[request.stopped] = true;

  // Bring-up and the first starts
  env_.bring_up();
  env_.clear_status();
  env_.memory.set_backpressure(0.7, 0.7, 0.6);
  env_.axil.write_ok(MSL_FE_RATE_K, msl::model::fe_rate_k_from_rate(synth.sample_rate_hz));
  env_.axil.write_ok(MSL_FE_CFG, MSL_FE_FORMAT_COMPLEX2 | MSL_FE_CFG_FE_ENABLE_MASK);
  tests::write_loop_registers(env_, loops);
  ring_ = std::make_unique<tb::RingReader>(tb_, env_.axil, env_.memory, MSL_RING_EPOCH);
  ring_->configure(0x3'2100'0000ull, 8);
  ring_->on_record = [this](const msl::model::RecordImage& image) {
    tb_.progress();
    int channel = static_cast<int>(tb::record_bits(image, 0, 8, 6));
    uint32_t generation = static_cast<uint32_t>(tb::record_bits(image, 0, 16, 2));
    // The generation has two bits, so the latest run started with it owns the record
    for (size_t run = runs.size(); run-- > 0;) {
      if (started_[run] && runs[run].channel == channel && generation_[run] == generation) {
        images_[run].push_back(image);
        return;
      }
    }
    tb_.error("record of channel " + std::to_string(channel) + " generation " + std::to_string(generation) +
              " belongs to no run");
  };
  env_.epoch_ring = ring_.get();
  for (size_t run = 0; run < runs.size(); run++) {
    if (started_later[run]) continue;
    uint32_t status = env_.start_channel(runs[run]);
    tb_.check(!(status & MSL_CH_STATUS_REFUSED_MASK), "start of channel " + std::to_string(runs[run].channel) + " refused");
    generation_[run] = (status & MSL_CH_STATUS_GEN_MASK) >> MSL_CH_STATUS_GEN_SHIFT;
    started_[run] = true;
    last_track_[runs[run].channel] = runs[run].track & MSL_CH_TRACK_MASK;
  }

  // Requests at exact core cycles while the samples flow
  env_.fe.load(pins_);
  env_.fe.set_gap_probability(gap);
  env_.fe.run();
  for (Request& request : requests) {
    while (env_.fe.taken() + 2048 < request.sample) env_.run_polling(1000, {ring_.get()});
    while (env_.fe.taken() < request.sample) tb_.run_core_cycles(1);
    if (request.kind != Kind::kRestart) tb_.run_core_cycles(request.delay);
    fire(request);
  }
  env_.stream_all({ring_.get()});
  env_.run_polling(30000, {ring_.get()});

  resolve();
  compare();

  // Nothing lost or stopped on the way
  uint32_t drops = env_.axil.read_ok(MSL_RING_DROPS(MSL_RING_EPOCH));
  tb_.check(drops == 0, "RING_DROPS(0) = " + std::to_string(drops));
  uint32_t lost = env_.axil.read_ok(MSL_FE_LOST);
  tb_.check(lost == 0, "FE_LOST = " + std::to_string(lost));
  uint32_t irq = env_.axil.read_ok(MSL_IRQ_STATUS);
  tb_.check(!(irq & (MSL_IRQ_CHAN_STOP_MASK | MSL_IRQ_STREAM_BREAK_MASK | MSL_IRQ_REFUSED_MASK)), "IRQ_STATUS " + hex(irq));
  env_.epoch_ring = nullptr;
}


Request track_change(Kind kind, size_t run, uint64_t sample, uint64_t delay, uint32_t spacing, uint32_t milliseconds) {
  Request request;
  request.kind = kind;
  request.run = run;
  request.sample = sample;
  request.delay = delay;
  request.value = track_word(spacing, milliseconds, profile_for(milliseconds));
  request.epochs_ahead = 3;
  return request;
}

Request start_request(Kind kind, size_t run, uint64_t sample, uint64_t delay, int satellite, uint64_t behind,
                      size_t stopped = kNone) {
  Request request;
  request.kind = kind;
  request.run = run;
  request.sample = sample;
  request.delay = delay;
  request.satellite = satellite;
  request.behind = behind;
  request.stopped = stopped;
  return request;
}

}  // namespace

// One active channel alone. Each run starts 24 to 56 blocks behind the writer, so the scheduler picks it block
// after block while it catches up, and spacing and integration length change during the catch-up and later, with
// and without AT_EPOCH, while the samples flow. The catch-up writes of the later runs step through the pick by
// 37 cycles from run to run.
MSL_TEST(win_lone, 125000, 31250) {
  RaceBench bench(env);
  bench.synth.format = msl::synth::Format::kComplex2;
  bench.synth.sample_rate_hz = 8e6;
  bench.synth.seed = env.tb.options().seed + 2020;
  bench.synth.satellites = {tests::loop_satellite(21, 612.4, -1350.0, 50.0, 0.3)};
  bench.loops = window_profiles();
  tb::ChannelSetup lone = tests::closed_channel(13, bench.synth, bench.synth.satellites[0], 2, track_word(3, 1, 0), 0.05, 8.0);
  uint64_t block = kSamplesPerBlock;
  bench.runs = {lone, lone};
  bench.requests = {
      start_request(Kind::kStart, 0, 40 * block + 100, 0, 0, 24),
      track_change(Kind::kTrack, 0, 40 * block + 100, 300, 5, 2),
      track_change(Kind::kTimedTrack, 0, 40 * block + 100, 900, 2, 5),
      track_change(Kind::kTrack, 0, 150 * block + 700, 0, 7, 1),
      track_change(Kind::kTimedTrack, 0, 190 * block + 450, 0, 4, 2),
      start_request(Kind::kRestart, 1, 250 * block + 100, 40, 0, 30, 0),
      track_change(Kind::kTrack, 1, 250 * block + 300, 500, 6, 5),
      track_change(Kind::kTimedTrack, 1, 250 * block + 300, 1500, 1, 1),
      track_change(Kind::kTrack, 1, 350 * block + 900, 0, 3, 2),
  };
  const uint32_t spacings[] = {5, 2, 6, 3};
  const uint32_t lengths[] = {2, 1, 5, 1};
  for (uint64_t round = 0; round < 5; round++) {
    size_t run = bench.runs.size();
    bench.runs.push_back(lone);
    uint64_t at = (420 + 90 * round) * block + 200;
    bench.requests.push_back(start_request(Kind::kRestart, run, at, 10 * round, 0, 56, run - 1));
    bench.requests.push_back(track_change(Kind::kTrack, run, at, 100 + 37 * round, spacings[round % 4], lengths[round % 4]));
    bench.requests.push_back(track_change(Kind::kTrack, run, at, 2500, spacings[(round + 1) % 4], lengths[(round + 1) % 4]));
    bench.requests.push_back(track_change(Kind::kTrack, run, at, 2500, spacings[(round + 2) % 4], lengths[(round + 2) % 4]));
  }
  bench.samples = (420 + 90 * 5 + 20) * block;
  bench.run();
}

// Four channels with their CH_TRACK written one request per 2.5 blocks, each 0 to 239 core cycles (one more per
// request) after the pins took the last sample of a block, so that the writes step cycle by cycle across the
// picks of that block. Three channels take plain writes, one timed ones two epochs ahead every 30 blocks. Eight starts of new channels step across
// the same picks, and one channel is stopped and restarted as soon as it reads idle.
MSL_TEST(win_race, 125000, 31250) {
  RaceBench bench(env);
  bench.synth.format = msl::synth::Format::kComplex2;
  bench.synth.sample_rate_hz = 8e6;
  bench.synth.seed = env.tb.options().seed + 3030;
  bench.synth.satellites = {tests::loop_satellite(4, 95.5, 1120.0, 49.0, 0.2), tests::loop_satellite(15, 702.3, -2210.0, 48.0, 0.6),
                            tests::loop_satellite(26, 333.3, 640.0, 50.0, 0.1), tests::loop_satellite(31, 1010.8, -480.0, 47.0, 0.9)};
  bench.loops = window_profiles();
  uint64_t block = kSamplesPerBlock;

  // Runs 0 to 3 from the start; 1 and 3 in open loop
  const int channels[] = {5, 17, 30, 46};
  for (int index = 0; index < 4; index++) {
    tb::ChannelSetup setup = tests::closed_channel(channels[index], bench.synth, bench.synth.satellites[index], 2 + index,
                                                   track_word(3, 1, 0), 0.04, 6.0);
    setup.open_loop = index % 2 == 1;
    bench.runs.push_back(setup);
  }

  // Requests: the round's channel and the delay step with the round
  constexpr int kRounds = 240;
  const uint32_t values[2][2] = {{track_word(3, 1, 0), track_word(5, 2, 1)}, {track_word(2, 1, 0), track_word(6, 1, 0)}};
  std::vector<size_t> current = {0, 1, 2, 3};
  std::vector<int> toggles(4, 0);
  size_t next_start = 0;
  for (int round = 0; round < kRounds; round++) {
    uint64_t sample = (8 + round * 5 / 2 + 1) * block;
    int slot = round % 4;

    // Restart of channel 17 as soon as it is idle, and starts of new channels, in rounds of their own
    if (round == 121) {
      size_t run = bench.runs.size();
      bench.runs.push_back(bench.runs[1]);
      bench.requests.push_back(start_request(Kind::kRestart, run, sample, 0, 1, 0, current[1]));
      current[1] = run;
      continue;
    }
    if (round % 28 == 14 && next_start < 8) {
      size_t run = bench.runs.size();
      tb::ChannelSetup setup = bench.runs[next_start % 4];
      setup.channel = 52 + static_cast<int>(next_start);
      bench.runs.push_back(setup);
      bench.requests.push_back(start_request(Kind::kStart, run, sample, static_cast<uint64_t>(round), next_start % 4, 0));
      next_start++;
      continue;
    }
    // A timed write waits until the one before is in force, one code period after its boundary, so channel 46
    // takes one every third turn
    if (slot == 3 && (round / 4) % 3 != 0) continue;
    int family = bench.runs[current[slot]].open_loop ? 1 : 0;
    toggles[slot] ^= 1;
    uint32_t value = values[family][toggles[slot]];
    Request request;
    request.kind = slot == 3 ? Kind::kTimedTrack : Kind::kTrack;
    request.run = current[slot];
    request.sample = sample;
    request.delay = static_cast<uint64_t>(round);
    request.value = value;
    request.epochs_ahead = 2;
    bench.requests.push_back(request);
  }
  bench.samples = (8 + kRounds * 5 / 2 + 24) * block;
  bench.run();
}
