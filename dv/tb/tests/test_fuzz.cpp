// Frames mutated by scapy against the model, on fixed seeds
#include <signal.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cstdlib>
#include <map>

#include "common.h"

using namespace model;

// Line-oriented pipe to the scapy mutator
class Mutator {
 public:
  bool start(uint32_t seed) {
    const char* script = getenv("MTOE_FUZZ_SCRIPT");
    const char* python = getenv("MTOE_PYTHON");
    if (!script) return false;
    if (!python) python = "python3";
    int to_child[2], from_child[2];
    if (pipe(to_child) || pipe(from_child)) return false;
    pid_ = fork();
    if (pid_ == 0) {
      dup2(to_child[0], 0);
      dup2(from_child[1], 1);
      close(to_child[1]);
      close(from_child[0]);
      std::string seed_text = std::to_string(seed);
      execlp(python, python, script, "--seed", seed_text.c_str(), (char*)nullptr);
      _exit(127);
    }
    close(to_child[0]);
    close(from_child[1]);
    to_ = fdopen(to_child[1], "w");
    from_ = fdopen(from_child[0], "r");
    return to_ && from_;
  }

  bool mutate(uint64_t index, const Bytes& frame, std::string& kind, bool& bad, Bytes& out) {
    fprintf(to_, "%llu %s\n", (unsigned long long)index, hex(frame).c_str());
    fflush(to_);
    char* line = nullptr;
    size_t size = 0;
    if (getline(&line, &size, from_) <= 0) {
      free(line);
      return false;
    }
    char kind_text[64], hex_text[8192];
    int bad_flag = 0;
    bool ok = sscanf(line, "%63s %d %8191s", kind_text, &bad_flag, hex_text) == 3;
    free(line);
    if (!ok) return false;
    kind = kind_text;
    bad = bad_flag;
    out.clear();
    for (size_t i = 0; hex_text[i] && hex_text[i + 1]; i += 2)
      out.push_back((uint8_t)strtoul(std::string(hex_text + i, 2).c_str(), nullptr, 16));
    return true;
  }

  ~Mutator() {
    if (to_) fclose(to_);
    if (from_) fclose(from_);
    if (pid_ > 0) waitpid(pid_, nullptr, 0);
  }

 private:
  static std::string hex(const Bytes& b) {
    static const char* digits = "0123456789abcdef";
    std::string s;
    for (uint8_t x : b) {
      s += digits[x >> 4];
      s += digits[x & 15];
    }
    return s;
  }
  pid_t pid_ = -1;
  FILE* to_ = nullptr;
  FILE* from_ = nullptr;
};

static void reopen(Bench& bench, uint32_t generation) {
  bench.settle(100);
  SessionSetup setup = bench.default_setup(0);
  setup.engine.isn += 0x01000000u * generation;
  setup.peer.isn += 0x02000000u * generation;
  bench.configure_session(0, setup);
  bench.command(0, reg::kCmdOpen);
  bench.run_until([&] { return bench.model.sessions[0].state == kEstablished && bench.ready_all(0); },
                  20000, "session reopened");
}

static void fuzz(Bench& bench) {
  Mutator mutator;
  if (!mutator.start(bench.options.seed)) {
    bench.fail("fuzz: cannot start the scapy mutator (MTOE_FUZZ_SCRIPT unset or no python)");
    return;
  }
  bring_up(bench, {0});
  bench.check_peer_stream = false;
  bench.check_ack_monotonic = true;
  for (const char* pattern : {"Previous segment", "ACKed segment that wasn't captured", "Out-Of-Order",
                              "retransmission", "Connection reset", "Duplicate", "window",
                              "Window", "Keep-Alive", "reused", "Spurious"})
    bench.expect_warning(pattern);
  bench.options.max_cycles = bench.cycle + bench.options.frames * 400 + 1000000;

  Peer::Session& peer = bench.peer.session(0);
  std::map<std::string, uint64_t> kinds;
  uint32_t generation = 1;
  uint64_t frames = bench.options.frames;
  for (uint64_t i = 0; i < frames; i++) {
    // Keep some data outstanding so ACK rules matter
    if (i % 40 == 7 && bench.strategy.idle()) bench.strategy.queue(make_order(bench, 0, (int)(bench.rng() % 4), 3));

    // Base segment: new data from where the engine is, or a pure ACK
    peer.snd_nxt = bench.model.sessions[0].rcv_nxt;
    Bytes payload = (bench.rng() % 4) ? random_bytes(bench, 1 + bench.rng() % 120) : Bytes();
    Frame base = bench.peer.make_segment(0, payload.empty() ? kAck : (kAck | kPsh), payload);
    std::string kind;
    bool bad = false;
    Bytes mutated;
    if (!mutator.mutate(i, build_frame(base), kind, bad, mutated)) {
      bench.fail("fuzz: mutator stopped at frame %llu", (unsigned long long)i);
      return;
    }
    kinds[kind]++;
    char context[96];
    snprintf(context, sizeof context, "fuzz seed %u frame %llu (%s)", bench.options.seed,
             (unsigned long long)i, kind.c_str());
    bench.context = context;
    // A gap longer than a verdict keeps the model's one-at-a-time view exact
    bench.mac_rx.send(mutated, bad, 16, kind == "valid" ? 0 : 1);
    bench.run_until([&] { return bench.mac_rx.idle(); }, 2000, "fuzz frame to enter");

    if (bench.model.sessions[0].state == kClosed) reopen(bench, ++generation);
    if (i % 250 == 249) {
      bench.settle(100);
      bench.check_session(0, context);
      check_drop_counters(bench, context);
      if (bench.errors) break;
    }
  }
  bench.context.clear();
  bench.settle(200);
  check_drop_counters(bench, "fuzz end");
  printf("fuzz: %llu frames, %u connections, kinds:", (unsigned long long)frames, generation);
  for (auto& [kind, count] : kinds) printf(" %s=%llu", kind.c_str(), (unsigned long long)count);
  printf("\n");
  bench.finish();
}

namespace {
struct Register {
  Register() { register_test("fuzz", fuzz); }
} registration;
}  // namespace
