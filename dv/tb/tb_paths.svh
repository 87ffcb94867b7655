// Hierarchical paths into the design

// Link word of one entry of one group, in the behavioral link RAM
`define TGR_LINK_WORD(group, entry) \
  tb_top.u_dut.u_bucket.g_group[group].u_group.u_link_ram.g_flops.mem_r[entry]
