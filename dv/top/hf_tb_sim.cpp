#include "verilated.h"

// errors counted by the simulator: checker assertions and monitor $error calls
extern "C" int hf_tb_sim_errors() { return Verilated::threadContextp()->errorCount(); }
