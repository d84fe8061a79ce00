// mh_crc32 against zlib

#include <zlib.h>

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <memory>
#include <random>

#include "Vmh_crc32.h"
#include "verilated.h"

namespace {

constexpr int kDataBytes = 60;
constexpr int kDataWords = kDataBytes / 4;

// Drive one word and compare with zlib
bool check(Vmh_crc32& dut, const uint8_t* bytes) {
  for (int i = 0; i < kDataWords; ++i) {
    uint32_t word;
    std::memcpy(&word, bytes + 4 * i, 4);
    dut.i_data[i] = word;
  }
  dut.eval();
  const uint32_t expected = crc32(0L, bytes, kDataBytes);
  if (dut.o_crc != expected) {
    std::printf("tb_crc32: mismatch, dut 0x%08x zlib 0x%08x\n", dut.o_crc, expected);
    return false;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Vmh_crc32 dut{context.get(), "crc"};
  std::mt19937_64 rng(7);
  uint8_t bytes[kDataBytes];
  long checked = 0;
  long failed = 0;

  // Check all zeros, all ones and every single-bit word
  std::memset(bytes, 0, sizeof bytes);
  failed += !check(dut, bytes);
  std::memset(bytes, 0xff, sizeof bytes);
  failed += !check(dut, bytes);
  checked += 2;
  for (int bit = 0; bit < kDataBytes * 8; ++bit) {
    std::memset(bytes, 0, sizeof bytes);
    bytes[bit / 8] = static_cast<uint8_t>(1u << (bit % 8));
    failed += !check(dut, bytes);
    ++checked;
  }
  std::printf("tb_crc32: %ld directed words checked\n", checked);

  // Check random words
  const long random_words = 200000;
  for (long n = 0; n < random_words && failed < 10; ++n) {
    for (auto& b : bytes) b = static_cast<uint8_t>(rng());
    failed += !check(dut, bytes);
    ++checked;
    if ((n + 1) % 50000 == 0) std::printf("tb_crc32: %ld random words checked\n", n + 1);
  }

  dut.final();
  if (failed != 0) {
    std::printf("FAIL tb_crc32: %ld of %ld words disagree with zlib\n", failed, checked);
    return 1;
  }
  std::printf("PASS tb_crc32: %ld words match zlib crc32\n", checked);
  return 0;
}
