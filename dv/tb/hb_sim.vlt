// Simulation build settings
`verilator_config

// Units that are instantiated once stay out of line, so a change in one of
// them only regenerates its own C++ files and the compiler cache serves the
// rest. This keeps the rebuild of a mutant copy short.
no_inline -module "hb_ing"
no_inline -module "hb_ing_parse"
no_inline -module "hb_ing_code"
no_inline -module "hb_sched"
no_inline -module "hb_ctx"
no_inline -module "hb_cmt"
no_inline -module "hb_cmt_frame"
no_inline -module "hb_csr"
no_inline -module "hb_csr_axil"
no_inline -module "hb_csr_counters"
no_inline -module "hb_csr_errlog"
no_inline -module "hb_csr_errq"
no_inline -module "hb_ctab"
no_inline -module "hb_ctab_check"
no_inline -module "hb_prior_conv"
no_inline -module "hb_fifo"
no_inline -module "hb_relay"
no_inline -module "hb_relay_seq"
no_inline -module "hb_relay_dec"
no_inline -module "hb_relay_parity"
no_inline -module "hb_emem"
no_inline -module "hb_emem_sched"
no_inline -module "hb_emem_rdnet"
no_inline -module "hb_emem_wrnet"
no_inline -module "hb_vnu"
no_inline -module "hb_cnu"
no_inline -module "hb_top"
