+incdir+rtl/include
+incdir+rtl/eng
rtl/lib/hb_ram_1p.v
rtl/eng/hb_cnu.v
rtl/eng/hb_cnu_node.v
rtl/eng/hb_emem.v
rtl/eng/hb_emem_rdnet.v
rtl/eng/hb_emem_sched.v
rtl/eng/hb_emem_wrnet.v
rtl/eng/hb_eng.v
rtl/eng/hb_gamma_hash.v
rtl/eng/hb_relay.v
rtl/eng/hb_relay_dec.v
rtl/eng/hb_relay_parity.v
rtl/eng/hb_relay_seq.v
rtl/eng/hb_vnu.v
rtl/eng/hb_vnu_node.v
rtl/eng/hb_vnu_soft.v
