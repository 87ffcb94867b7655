// Hierarchical paths into the design

`ifndef TB_PATHS_SVH
`define TB_PATHS_SVH

// Link word of one entry of one group, in the behavioral link RAM
`define TGR_LINK_WORD(group, entry) \
  tb_top.u_dut.u_bucket.g_group[group].u_group.u_link_ram.g_flops.mem_r[entry]

// First copy of the programmed LATENCY register
`define TGR_LATENCY_COPY0 tb_top.u_dut.u_csr.u_latency.u_copy0.value_r

// Copies of the active LATENCY and WINDOW registers
`define TGR_ACTIVE_LATENCY_COPY1 tb_top.u_dut.u_trig.u_time.u_latency.u_copy1.value_r
`define TGR_ACTIVE_WINDOW_COPY2 tb_top.u_dut.u_trig.u_time.u_window.u_copy2.value_r

// Counter of one index in address order, from LOST_HITS to SCRUBBED
`define TGR_COUNTER(index) tb_top.u_dut.u_csr.counter_r[index]

// GATED_HITS counter, which is kept apart from the indexed counters
`define TGR_GATED_HITS tb_top.u_dut.u_csr.gated_hits_r

// Free count that the alloc reports to the ingress for one group
`define TGR_FREE_COUNT(group) tb_top.u_dut.free_count[group]

// Record pushed into the stream of one group, and the records queued in it
`define TGR_STEER_PUSH(group) tb_top.u_dut.u_ingress.g_stream[group].u_stream.i_rec_push
`define TGR_STREAM_RECORDS(group) tb_top.u_dut.u_ingress.g_stream[group].u_stream.o_rec_count

// Items (records and close markers) queued in the stream of one group
`define TGR_STREAM_ITEMS(group) tb_top.u_dut.u_ingress.g_stream[group].u_stream.o_count

`endif
