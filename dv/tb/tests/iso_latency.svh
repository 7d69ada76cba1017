// ============================================================================
// iso_latency.svh : isochronous read misses beside a saturated memory port
// ============================================================================

localparam int IL_LOAD_HOSTS = 3;
localparam int IL_PROBE_HOST = 3;
localparam int IL_PORT = 0;
localparam logic [19:0] IL_LOAD_MB = 20'h010;
localparam logic [19:0] IL_LOAD_LAST_MB = 20'h01F;
localparam logic [19:0] IL_PROBE_MB = 20'h030;
localparam logic [19:0] IL_REMAP_OFFSET = 20'h100;
localparam real IL_SATURATED = 0.95;

typedef struct {
  int     probes;
  real    mean_last;
  longint worst_last;
  real    mean_first;
  longint worst_first;
  longint cycles;
  longint r_beats;
  bit     load_outlasted;
} il_result_t;

addr_t il_load[IL_LOAD_HOSTS][$];
addr_t il_probe[$];

// Memory port of a host line. Both windows move their lines by the same offset.
function automatic int il_port_of(addr_t host);
  addr_t translated;
  translated = host + (addr_t'(IL_REMAP_OFFSET) << 20);
  return hly_model_slice_of(longint'(translated >> 6)) < int'(SLICES) / 2 ? 0 : 1;
endfunction

// Lines of the load and probe windows that the chosen memory port serves
function automatic void il_pick_lines(int load_lines, int probes);
  addr_t host;
  int taken;
  host  = addr_t'(IL_LOAD_MB) << 20;
  taken = 0;
  while (taken < IL_LOAD_HOSTS * load_lines) begin
    if (il_port_of(host) == IL_PORT) begin
      il_load[taken % IL_LOAD_HOSTS].push_back(host);
      taken++;
    end
    host += 64;
  end
  host = addr_t'(IL_PROBE_MB) << 20;
  while (il_probe.size() < probes) begin
    if (il_port_of(host) == IL_PORT) il_probe.push_back(host);
    host += 64;
  end
endfunction

function automatic int unsigned il_load_pending();
  return g_host[0].u_host.pending() + g_host[1].u_host.pending() + g_host[2].u_host.pending();
endfunction

// One run from an empty cache: the load hosts' misses, then the probe
// host's misses through window 1 with the given ISO bit
task automatic il_run(bit iso, int outstanding, int warmup, int gap, output il_result_t result);
  hly_axi_txn probes[$];
  hly_axi_txn txn;
  longint start;
  longint latency;
  int sent;
  int done;
  string what;
  what = iso ? "ISO set" : "ISO clear";

  set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), IL_LOAD_MB, IL_LOAD_LAST_MB,
             IL_LOAD_MB + IL_REMAP_OFFSET);
  set_window(1, win_ctrl(1'b1, 0, iso, 0, 1'b0, 1'b0), IL_PROBE_MB, IL_PROBE_MB,
             IL_PROBE_MB + IL_REMAP_OFFSET);
  commit_windows(10_000);
  hosts_outstanding(outstanding, 16);

  // Load on every host but the probe host
  for (int h = 0; h < IL_LOAD_HOSTS; h++) begin
    foreach (il_load[h][i]) begin
      host_push(h, make_burst(1'b0, il_load[h][i], 8'd1, 3'd5, BURST_INCR, 6'(i % 64)));
    end
  end
  wait_cycles(warmup);

  // Probes at a fixed pace while the port is watched
  result = '{default: 0};
  start = cycle;
  sent = 0;
  done = 0;
  while (done < il_probe.size()) begin
    if (sent < il_probe.size() && (cycle - start) % gap == 0) begin
      txn = make_burst(1'b0, il_probe[sent], 8'd1, 3'd5, BURST_INCR, 6'(sent % 64));
      host_push(IL_PROBE_HOST, txn);
      probes.push_back(txn);
      sent++;
    end
    @(posedge clk);
    result.cycles++;
    result.r_beats += longint'(mem_rvalid[IL_PORT] && mem_rready[IL_PORT]);
    done = 0;
    foreach (probes[i]) done += int'(probes[i].done);
    if (cycle - start > 200_000) begin
      tb_fail($sformatf("%s: %0d of %0d probes done after 200000 cycles", what, done,
                        il_probe.size()));
      break;
    end
  end
  result.load_outlasted = il_load_pending() != 0;
  hosts_wait_idle(200_000);

  // AR handshake to the last R beat, and to the first
  result.probes = probes.size();
  foreach (probes[i]) begin
    latency = probes[i].t_done - probes[i].t_addr;
    result.mean_last += real'(latency);
    if (latency > result.worst_last) result.worst_last = latency;
    latency = probes[i].t_first - probes[i].t_addr;
    result.mean_first += real'(latency);
    if (latency > result.worst_first) result.worst_first = latency;
    if (probes[i].resp.size() == 0 || probes[i].resp[0] != 2'b00) begin
      tb_fail($sformatf("%s: probe %0d at 0x%010h not answered OKAY", what, i, probes[i].addr));
    end
  end
  result.mean_last /= real'(result.probes);
  result.mean_first /= real'(result.probes);

  $display("iso_latency %s: %0d probes, AR handshake to last R beat mean %0.1f worst %0d cycles",
           what, result.probes, result.mean_last, result.worst_last);
  $display("iso_latency %s: AR handshake to first R beat mean %0.1f worst %0d cycles", what,
           result.mean_first, result.worst_first);
  $display("iso_latency %s: memory port %0d carried R beats on %0.1f%% of %0d cycles", what,
           IL_PORT, 100.0 * real'(result.r_beats) / real'(result.cycles), result.cycles);

  // Without a saturated port the comparison means nothing
  if (!result.load_outlasted) begin
    tb_fail($sformatf("%s: the load drained before the last probe finished", what));
  end
  if (real'(result.r_beats) < IL_SATURATED * real'(result.cycles)) begin
    tb_fail($sformatf("%s: memory port %0d carried R beats on %0d of %0d cycles, not saturated",
                      what, IL_PORT, result.r_beats, result.cycles));
  end
endtask

task automatic test_iso_latency();
  il_result_t plain;
  il_result_t iso;
  int load_lines = 1200;
  int probes = 64;
  int warmup = 300;
  int gap = 20;
  int outstanding = 64;
  void'($value$plusargs("LOAD_LINES=%d", load_lines));
  void'($value$plusargs("OUTSTANDING=%d", outstanding));
  void'($value$plusargs("PROBES=%d", probes));
  il_pick_lines(load_lines, probes);

  il_run(1'b0, outstanding, warmup, gap, plain);
  reset_block(5);
  il_run(1'b1, outstanding, warmup, gap, iso);

  $display("iso_latency_mean_cycles=%0.1f/%0.1f iso_latency_worst_cycles=%0d/%0d (ISO clear/set)",
           plain.mean_last, iso.mean_last, plain.worst_last, iso.worst_last);

  // Both figures in one message, because the run stops at its first error
  if (!(iso.mean_last < plain.mean_last) || !(iso.worst_last < plain.worst_last)) begin
    tb_fail($sformatf("ISO latency not below the latency without ISO: mean %0.1f against %0.1f, worst %0d against %0d cycles",
                      iso.mean_last, plain.mean_last, iso.worst_last, plain.worst_last));
  end
endtask

initial begin
  if (test_selected("iso_latency")) begin
    wait_ready();
    test_iso_latency();
    finish_test();
  end
end
