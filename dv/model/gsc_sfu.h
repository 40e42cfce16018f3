// SFU functions, bit-exact to the table-and-quadratic algorithm
#pragma once

#include <cstdint>

namespace gsc {
namespace sfu {

enum class Table { Rcp = 0, Rsq = 1, RsqOdd = 2, Ex2 = 3, Lg2 = 4 };

struct Coefficients {
  int64_t c0, c1, c2;
};

Coefficients coefficients(Table table, unsigned segment);

uint32_t rcp(uint32_t a);
uint32_t rsq(uint32_t a);
uint32_t ex2(uint32_t a);
uint32_t lg2(uint32_t a);

}  // namespace sfu
}  // namespace gsc
