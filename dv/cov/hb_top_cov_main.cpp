// Coverage build of the top-level testbench
#include "Vhb_top_tb.h"
#include "hb_cov_main.h"

int main(int argc, char** argv) { return run_with_coverage<Vhb_top_tb>(argc, argv); }
