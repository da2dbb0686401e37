#include <cinttypes>

#include "amo_steps.h"
#include "amo_tests.h"

// PASSED READS ANSWERED WITH ERROR
// The slice may answer a failed read with data (the error beats of its fill), while every error
// response upstream carries zero data. Each policy and each scope below the reserved one.
AMO_TEST(amo_probe_read_error_data) {
  setup(h);
  h.slice.config.read_error = 1.0;
  h.slice.config.read_error_data = 0xA5;
  int id = 10;
  for (int policy = 0; policy < 4; ++policy)
    for (int scope = 0; scope < 3; ++scope) {
      uint64_t chunk = kRegionBase[policy] + 0x1400 + uint64_t(scope) * 0x100;
      h.slice.config.error_lines.insert(chunk >> 7);
      h.board.error_lines.insert(chunk >> 7);
      AmoResponse rsp;
      if (!h.read_chunk(id, chunk, &rsp, scope)) {
        TB_ERROR("policy %d scope %d: read not answered", policy, scope);
        continue;
      }
      if (!rsp.error) TB_ERROR("policy %d scope %d: read the slice failed answered without error", policy, scope);
      int nonzero = 0;
      for (int b = 0; b < 64; ++b) nonzero += rsp.data[b] != 0;
      if (nonzero)
        TB_ERROR("policy %d scope %d: error response carries %d non-zero bytes (byte 0 is %02x)", policy, scope,
                 nonzero, rsp.data[0]);
      id = id % 40 + 1;
    }
  if (h.slice.own_fetches != 0) TB_ERROR("%" PRIu64 " fetches of the unit for plain reads", h.slice.own_fetches);
  h.slice.config.read_error = 0;
  h.wait_idle();
}
