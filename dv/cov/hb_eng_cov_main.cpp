// Coverage build of the engine testbench
#include "Vhb_eng_tb.h"
#include "hb_cov_main.h"

int main(int argc, char** argv) { return run_with_coverage<Vhb_eng_tb>(argc, argv); }
