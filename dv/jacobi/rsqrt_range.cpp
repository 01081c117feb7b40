#include <cstdint>
#include <cstdio>

#include "Vysr_fp_rsqrt.h"

int main() {
  const int latency = 26;
  const uint32_t count = 1u << 24;
  Vysr_fp_rsqrt cell;
  uint64_t failures = 0;
  uint32_t lowest = 255;
  uint32_t highest = 0;

  cell.clk = 0;
  cell.eval();
  for (uint32_t cycle = 0; cycle < count + latency; cycle++) {
    uint32_t index = cycle < count ? cycle : count - 1;
    // exponents 127 and 128 give a scale of zero, so the result exponent is the Newton result's own
    uint32_t exponent = (index >> 23) ? 128 : 127;
    cell.a = (exponent << 23) | (index & 0x7FFFFF);
    cell.clk = 1;
    cell.eval();
    cell.clk = 0;
    cell.eval();
    // once the pipeline is full, every result belongs to one of the inputs above
    if (cycle > latency) {
      uint32_t result = cell.y;
      uint32_t result_exponent = (result >> 23) & 0xFF;
      if (result_exponent < lowest) lowest = result_exponent;
      if (result_exponent > highest) highest = result_exponent;
      if ((result >> 31) || result_exponent < 126 || result_exponent > 127) {
        if (failures < 8) std::printf("cycle %u gives %08x\n", cycle, result);
        failures++;
      }
    }
  }
  std::printf("rsqrt_range: %u inputs, result exponents %u to %u, %llu outside 126..127\n", count, lowest, highest,
              static_cast<unsigned long long>(failures));
  return failures ? 1 : 0;
}
