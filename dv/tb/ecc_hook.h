#pragma once

#include <cstdio>
#include <string>
#include <vector>

#include "harness.h"
#include "svdpi.h"
#include "verilated.h"

extern "C" void idl_inject_error(int set, int way, int word, int bit_a, int bit_b);

namespace idl {

// scope of the injection module bound into the data array of one slice; the generate block naming
// depends on the simulator
inline svScope data_array_scope(int slice) {
  static std::vector<svScope> cache(64, nullptr);
  if (cache[slice]) return cache[slice];
  const std::string index = std::to_string(slice);
  const std::vector<std::string> names = {
      "TOP.idl_top.gen_slice[" + index + "].u_slice.u_data_array.u_ecc_inject",
      "TOP.idl_top.gen_slice__BRA__" + index + "__KET__.u_slice.u_data_array.u_ecc_inject",
      "TOP.idl_top.gen_slices[" + index + "].u_slice.u_data_array.u_ecc_inject",
      "TOP.idl_top.gen_slices__BRA__" + index + "__KET__.u_slice.u_data_array.u_ecc_inject",
  };
  for (const std::string& name : names) {
    svScope scope = svGetScopeFromName(name.c_str());
    if (scope) return cache[slice] = scope;
  }
  Verilated::scopesDump();
  fail("no data array scope found for slice %d (available scopes printed above)", slice);
}

// flip bit_a and, unless negative, bit_b of codeword word (0 to 7) of the line at (set, way) of a slice;
// bits 0 to 63 are data and 64 to 71 check bits
inline void inject_error(int slice, int set, int way, int word, int bit_a, int bit_b = -1) {
  svSetScope(data_array_scope(slice));
  idl_inject_error(set, way, word, bit_a, bit_b);
}

}  // namespace idl
