// Hierarchical paths into the design

// Link word of one entry of one group, in the behavioral link RAM
`define TGR_LINK_WORD(group, entry) \
  tb_top.u_dut.u_bucket.g_group[group].u_group.u_link_ram.g_flops.mem_r[entry]

// First copy of the programmed LATENCY register
`define TGR_LATENCY_COPY0 tb_top.u_dut.u_csr.u_latency.u_copy0.value_r
