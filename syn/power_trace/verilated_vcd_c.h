// The power build records SAIF instead of VCD. The harness includes this header by the name of the
// VCD writer's, through -iquote, and keeps its class name for the SAIF writer.
#pragma once

#include "verilated_saif_c.h"

class VerilatedVcdC : public VerilatedSaifC {};
