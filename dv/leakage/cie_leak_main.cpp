// Leakage trace driver

#include <openssl/evp.h>

#include <algorithm>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vcie_leak_tb.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace {

constexpr int KEY_WORDS = 8;
constexpr int BLOCK_WORDS = 4;
constexpr int RESULT_TIMEOUT = 5000;
constexpr int IDLE_CYCLES = 4;
constexpr const char* UNIT_SCOPE = "TOP.cie_leak_tb.u_mdu";

// Fixed key of the fixed set and the public blocks D(0) and D(1) of every
// job, written most significant word first as in the SystemVerilog vectors.
constexpr uint32_t FIXED_KEY[KEY_WORDS] = {0x01234567, 0x89abcdef, 0x12345678, 0x9abcdef0,
                                           0x23456789, 0xabcdef01, 0x3456789a, 0xbcdef012};
constexpr int JOB_BLOCKS = 2;
constexpr uint32_t PUBLIC_BLOCKS[JOB_BLOCKS][BLOCK_WORDS] = {
    {0x02000000, 0x00000123, 0x00000000, 0x5a17e90c},
    {0x02010000, 0x00000123, 0x00000000, 0x5a17e90c}};

struct Options {
  std::string out_dir;
  std::string mode = "masked";
  long traces = 50000;
  uint64_t seed = 0;
  std::vector<std::string> skipped;
};

// xoshiro256** seeded through splitmix64
class Random {
 public:
  explicit Random(uint64_t seed) {
    for (auto& word : state_) {
      seed += 0x9e3779b97f4a7c15ULL;
      uint64_t mixed = seed;
      mixed = (mixed ^ (mixed >> 30)) * 0xbf58476d1ce4e5b9ULL;
      mixed = (mixed ^ (mixed >> 27)) * 0x94d049bb133111ebULL;
      word = mixed ^ (mixed >> 31);
    }
  }
  uint64_t next() {
    const uint64_t result = rotl(state_[1] * 5, 7) * 9;
    const uint64_t shifted = state_[1] << 17;
    state_[2] ^= state_[0];
    state_[3] ^= state_[1];
    state_[1] ^= state_[2];
    state_[0] ^= state_[3];
    state_[2] ^= shifted;
    state_[3] = rotl(state_[3], 45);
    return result;
  }
  uint32_t next32() { return static_cast<uint32_t>(next() >> 32); }

 private:
  static uint64_t rotl(uint64_t value, int count) {
    return (value << count) | (value >> (64 - count));
  }
  uint64_t state_[4];
};

// One variable of the unit as a byte range with its valid bits
struct Signal {
  std::string name;
  const uint8_t* data;
  size_t bytes;
  size_t offset;
  size_t bits;
};

class ToggleCounter {
 public:
  void collect(VerilatedContext* context, FILE* listing, const std::vector<std::string>& skipped) {
    const VerilatedScopeNameMap* scopes = context->scopeNameMap();
    if (!scopes) {
      fail("no scope table, build with --public-flat-rw");
    }
    const std::string prefix = UNIT_SCOPE;
    for (const auto& scope_entry : *scopes) {
      const std::string scope_name = scope_entry.first;
      if (scope_name != prefix && scope_name.rfind(prefix + ".", 0) != 0) continue;
      const VerilatedVarNameMap* vars = scope_entry.second->varsp();
      if (!vars) continue;
      for (const auto& var_entry : *vars) {
        const VerilatedVar& var = var_entry.second;
        if (var.isParam()) continue;
        switch (var.vltype()) {
          case VLVT_UINT8:
          case VLVT_UINT16:
          case VLVT_UINT32:
          case VLVT_UINT64:
          case VLVT_WDATA: break;
          default:
            std::fprintf(stderr, "leakage: %s.%s has an unsupported type\n", scope_name.c_str(),
                         var_entry.first);
            std::exit(1);
        }
        const size_t element_bytes = var.entSize();
        const size_t total_bytes = var.totalSize();
        const size_t element_bits = var.entBits();
        if (element_bytes == 0 || total_bytes % element_bytes != 0 ||
            element_bits > 8 * element_bytes) {
          fail("unexpected variable layout");
        }
        Signal signal;
        signal.name = scope_name.substr(std::strlen("TOP.")) + "." + var_entry.first;

        // leave out the variables named by --skip, to find what carries a leak
        const std::string unit_path = prefix.substr(std::strlen("TOP.")) + ".";
        bool skip = false;
        for (const std::string& name : skipped) skip = skip || signal.name == unit_path + name;
        if (skip) {
          std::printf("leakage: not counting %s\n", signal.name.c_str());
          continue;
        }
        signal.data = static_cast<const uint8_t*>(var.datap());
        signal.bytes = total_bytes;
        signal.offset = image_bytes_;
        signal.bits = element_bits * (total_bytes / element_bytes);
        image_bytes_ += (total_bytes + 7) / 8 * 8;
        signals_.push_back(signal);

        // valid bits of every element, low bits first
        mask_.resize(image_bytes_, 0);
        for (size_t element = 0; element < total_bytes / element_bytes; element++) {
          for (size_t bit = 0; bit < element_bits; bit++) {
            mask_[signal.offset + element * element_bytes + bit / 8] |=
                static_cast<uint8_t>(1u << (bit % 8));
          }
        }
        total_bits_ += signal.bits;
        std::fprintf(listing, "%s %zu\n", signal.name.c_str(), signal.bits);
      }
    }
    if (signals_.empty()) fail("no signals found under " + prefix);
    previous_.assign(image_bytes_, 0);
    current_.assign(image_bytes_, 0);
    snapshot(previous_);
  }

  // bits changed since the last call
  unsigned step() {
    snapshot(current_);
    unsigned changed = 0;
    const auto* now = reinterpret_cast<const uint64_t*>(current_.data());
    const auto* before = reinterpret_cast<const uint64_t*>(previous_.data());
    const auto* valid = reinterpret_cast<const uint64_t*>(mask_.data());
    for (size_t word = 0; word < image_bytes_ / 8; word++) {
      changed += __builtin_popcountll((now[word] ^ before[word]) & valid[word]);
    }
    current_.swap(previous_);
    return changed;
  }

  bool ready() const { return !signals_.empty(); }
  size_t signal_count() const { return signals_.size(); }
  size_t total_bits() const { return total_bits_; }

  [[noreturn]] static void fail(const std::string& message) {
    std::fprintf(stderr, "leakage: %s\n", message.c_str());
    std::exit(1);
  }

 private:
  void snapshot(std::vector<uint8_t>& image) {
    for (const Signal& signal : signals_) {
      std::memcpy(image.data() + signal.offset, signal.data, signal.bytes);
    }
  }

  std::vector<Signal> signals_;
  std::vector<uint8_t> mask_;
  std::vector<uint8_t> previous_;
  std::vector<uint8_t> current_;
  size_t image_bytes_ = 0;
  size_t total_bits_ = 0;
};

[[noreturn]] void fail(const std::string& message) { ToggleCounter::fail(message); }

// AES-256 of one block, vectors as 32-bit words low word first
void reference_encrypt(const uint32_t* key, const uint32_t* plain, uint32_t* cipher) {
  uint8_t key_bytes[32];
  uint8_t in_bytes[16];
  uint8_t out_bytes[32];
  for (int i = 0; i < 32; i++) key_bytes[i] = key[(255 - 8 * i) / 32] >> ((255 - 8 * i) % 32 - 7);
  for (int i = 0; i < 16; i++) in_bytes[i] = plain[(127 - 8 * i) / 32] >> ((127 - 8 * i) % 32 - 7);
  EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  int length = 0;
  bool ok = context && EVP_EncryptInit_ex(context, EVP_aes_256_ecb(), nullptr, key_bytes, nullptr);
  ok = ok && EVP_CIPHER_CTX_set_padding(context, 0);
  ok = ok && EVP_EncryptUpdate(context, out_bytes, &length, in_bytes, 16) && length == 16;
  EVP_CIPHER_CTX_free(context);
  if (!ok) fail("OpenSSL encryption failed");
  std::memset(cipher, 0, 16);
  for (int i = 0; i < 16; i++) {
    cipher[(127 - 8 * i) / 32] |= static_cast<uint32_t>(out_bytes[i]) << ((127 - 8 * i) % 32 - 7);
  }
}

Options parse(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    auto value = [&](const char* name) -> const char* {
      const size_t length = std::strlen(name);
      return arg.compare(0, length, name) == 0 ? arg.c_str() + length : nullptr;
    };
    if (const char* text = value("--out=")) {
      options.out_dir = text;
    } else if (const char* text = value("--mode=")) {
      options.mode = text;
    } else if (const char* text = value("--traces=")) {
      options.traces = std::strtol(text, nullptr, 10);
    } else if (const char* text = value("--seed=")) {
      options.seed = std::strtoull(text, nullptr, 0);
    } else if (const char* text = value("--skip=")) {
      options.skipped.push_back(text);
    } else if (arg.rfind("+verilator", 0) != 0) {
      fail("unknown option " + arg);
    }
  }
  if (options.out_dir.empty() || options.traces <= 0) fail("give --out and a positive --traces");
  if (options.mode != "masked" && options.mode != "zero") fail("mode is masked or zero");
  return options;
}

}  // namespace

int main(int argc, char** argv) {
  const Options options = parse(argc, argv);
  const auto start_time = std::chrono::steady_clock::now();
  const bool masks_zero = options.mode == "zero";

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vcie_leak_tb>(context.get());
  Random random(options.seed);
  constexpr int shares = static_cast<int>(sizeof(top->driver_mdu_key_shares_i) / 4 / KEY_WORDS);

  // Settle the inputs with the clock low, then take the edge and count the
  // bits that changed since the previous edge.
  ToggleCounter counter;
  auto settle = [&]() {
    top->clk_i = 0;
    top->eval();
  };
  auto edge = [&]() -> unsigned {
    top->clk_i = 1;
    top->eval();
    return counter.ready() ? counter.step() : 0;
  };

  // reset, then seed the DRBG
  top->rst_ni = 0;
  top->driver_mdu_req_valid_i = 0;
  top->driver_mdu_masks_zero_i = masks_zero;
  for (int i = 0; i < 4; i++) {
    settle();
    edge();
  }
  top->rst_ni = 1;
  for (int word = 0; word < 5; word++) top->driver_drbg_seed_i[word] = random.next32();
  top->driver_drbg_seed_valid_i = 1;
  int waited = 0;
  do {
    settle();
    edge();
    if (++waited > RESULT_TIMEOUT) fail("DRBG never became valid");
  } while (!top->drbg_driver_valid_o);
  top->driver_drbg_seed_valid_i = 0;
  std::printf("leakage: %s run, DRBG valid after %d cycles\n", options.mode.c_str(), waited);

  // list the counted signals
  const std::string listing_path = options.out_dir + "/signals.txt";
  FILE* listing = std::fopen(listing_path.c_str(), "w");
  if (!listing) fail("cannot write " + listing_path);
  counter.collect(context.get(), listing, options.skipped);
  std::fclose(listing);
  std::printf("leakage: %zu signals, %zu bits under %s\n", counter.signal_count(),
              counter.total_bits(), UNIT_SCOPE);

  const std::string trace_path = options.out_dir + "/traces_" + options.mode + ".u16";
  const std::string set_path = options.out_dir + "/sets_" + options.mode + ".u8";
  FILE* trace_file = std::fopen(trace_path.c_str(), "wb");
  FILE* set_file = std::fopen(set_path.c_str(), "wb");
  if (!trace_file || !set_file) fail("cannot write the trace files");

  uint32_t public_blocks[JOB_BLOCKS][BLOCK_WORDS];
  for (int block = 0; block < JOB_BLOCKS; block++) {
    for (int word = 0; word < BLOCK_WORDS; word++) {
      public_blocks[block][word] = PUBLIC_BLOCKS[block][BLOCK_WORDS - 1 - word];
    }
  }
  std::vector<uint16_t> trace;
  size_t samples = 0;
  long fixed_count = 0;
  const long progress_step = options.traces / 10 > 0 ? options.traces / 10 : 1;
  for (long index = 0; index < options.traces; index++) {
    // pick the set, then share the key
    const uint8_t fixed = random.next() & 1;
    fixed_count += fixed;
    uint32_t key[KEY_WORDS];
    for (int word = 0; word < KEY_WORDS; word++) {
      key[word] = fixed ? FIXED_KEY[KEY_WORDS - 1 - word] : random.next32();
    }
    uint32_t last[KEY_WORDS];
    std::memcpy(last, key, sizeof(key));
    for (int share = 0; share < shares; share++) {
      for (int word = 0; word < KEY_WORDS; word++) {
        uint32_t value = last[word];
        if (share + 1 < shares) {
          value = masks_zero ? 0 : random.next32();
          last[word] ^= value;
        }
        top->driver_mdu_key_shares_i[share * KEY_WORDS + word] = value;
      }
    }
    for (int block = 0; block < JOB_BLOCKS; block++) {
      for (int word = 0; word < BLOCK_WORDS; word++) {
        top->driver_mdu_blocks_i[block * BLOCK_WORDS + word] = public_blocks[block][word];
      }
    }
    top->driver_mdu_req_valid_i = 1;

    // offer the job until it is taken
    waited = 0;
    trace.clear();
    for (;;) {
      settle();
      const bool taken = top->mdu_driver_req_ready_o;
      const unsigned changed = edge();
      if (taken) {
        trace.push_back(static_cast<uint16_t>(changed));
        break;
      }
      if (++waited > RESULT_TIMEOUT) fail("request never taken");
    }
    top->driver_mdu_req_valid_i = 0;
    for (int word = 0; word < shares * KEY_WORDS; word++) top->driver_mdu_key_shares_i[word] = 0;
    for (int word = 0; word < JOB_BLOCKS * BLOCK_WORDS; word++) top->driver_mdu_blocks_i[word] = 0;

    // one sample per cycle up to the cycle that shows the result
    do {
      settle();
      trace.push_back(static_cast<uint16_t>(edge()));
      if (trace.size() > RESULT_TIMEOUT) fail("no result");
    } while (!top->mdu_driver_key_valid_o);

    // check the session key against OpenSSL
    for (int block = 0; block < JOB_BLOCKS; block++) {
      uint32_t expected[BLOCK_WORDS];
      reference_encrypt(key, public_blocks[block], expected);
      for (int word = 0; word < BLOCK_WORDS; word++) {
        if (top->mdu_driver_key_o[block * BLOCK_WORDS + word] != expected[word]) {
          fail("session key block " + std::to_string(block) + " differs from OpenSSL in trace " +
               std::to_string(index));
        }
      }
    }
    if (samples == 0) samples = trace.size();
    if (trace.size() != samples) {
      fail("trace " + std::to_string(index) + " has " + std::to_string(trace.size()) +
           " samples, the first had " + std::to_string(samples));
    }
    if (std::fwrite(trace.data(), sizeof(uint16_t), samples, trace_file) != samples ||
        std::fwrite(&fixed, 1, 1, set_file) != 1) {
      fail("trace write failed");
    }
    for (int i = 0; i < IDLE_CYCLES; i++) {
      settle();
      edge();
    }
    if ((index + 1) % progress_step == 0) {
      std::printf("leakage: %s run, %ld of %ld traces\n", options.mode.c_str(), index + 1,
                  options.traces);
      std::fflush(stdout);
    }
  }
  if (std::fclose(trace_file) != 0 || std::fclose(set_file) != 0) fail("trace close failed");

  // run summary for the t-test
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start_time).count();
  const std::string info_path = options.out_dir + "/info_" + options.mode + ".txt";
  FILE* info = std::fopen(info_path.c_str(), "w");
  if (!info) fail("cannot write " + info_path);
  std::fprintf(info, "mode %s\ntraces %ld\nsamples %zu\nfixed %ld\nshares %d\n",
               options.mode.c_str(), options.traces, samples, fixed_count, shares);
  std::fprintf(info, "signals %zu\nbits %zu\nskipped %zu\nseconds %.1f\n",
               counter.signal_count(), counter.total_bits(), options.skipped.size(), seconds);
  std::fclose(info);
  std::printf("leakage: %s run, %ld traces of %zu samples (%ld fixed) in %.1f s\n",
              options.mode.c_str(), options.traces, samples, fixed_count, seconds);
  return 0;
}
