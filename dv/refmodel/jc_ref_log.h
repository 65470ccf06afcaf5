// Commit log lines
#pragma once

#include <cstdio>

#include "jc_ref_hart.h"

namespace jc {

// Write one step as lines in the format of Spike's commit log, exception lines included
void write_log(FILE* file, unsigned core, const Commit& commit);

}  // namespace jc
