// Testbench time

#ifndef TB_CLOCK_H
#define TB_CLOCK_H

#include <cstdint>

namespace tb {

// Cycle counts the rising edges so far, and in_reset holds for the coming edge
struct Clock {
  uint64_t cycle = 0;
  bool in_reset = true;
  bool powered = false;        // a reset edge has been taken since power-up
  uint64_t since_reset = 0;    // cycles since the last reset edge
};

}  // namespace tb

#endif
