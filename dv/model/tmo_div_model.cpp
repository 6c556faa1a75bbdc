#include "tmo_div_model.h"

#include <cstdlib>

namespace tmo {

DivResult divide(u128 num, uint64_t den) {
  // Operands wider than the ports are a fault of the caller.
  if ((num >> kDivNumBits) != 0 || (den >> kDivDenBits) != 0) std::abort();
  DivResult r;
  if (den == 0) {
    r.quo = kDivQuoMax;
    r.sat = true;
    return r;
  }
  const u128 q = num / den;
  if (q > kDivQuoMax) {
    r.quo = kDivQuoMax;
    r.sat = true;
    return r;
  }
  r.quo = uint64_t(q);
  return r;
}

}  // namespace tmo
