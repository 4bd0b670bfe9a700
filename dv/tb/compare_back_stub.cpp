#include "compare.h"

namespace kb {

void add_back_compares(CompareList&, int) {}

}  // namespace kb
