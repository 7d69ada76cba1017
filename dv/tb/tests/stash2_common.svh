// ============================================================================
// stash2_common.svh : helpers of the two-port stash tests
// ============================================================================

// ----------------------------------------------------------------------------
// Address plan
// ----------------------------------------------------------------------------

// Port 1 owns the lower-numbered ring, and both rings map the same channels,
// so a decision that ignored RING_CTRL.PORT would pick the other port's ring
localparam int S2_RING[STASH_PORTS] = '{3, 2};
localparam int S2_WIN_RING[STASH_PORTS] = '{5, 4};
localparam int S2_RING_PART[STASH_PORTS] = '{ST_RING_PART, 3};
localparam logic [19:0] S2_RING_MB[STASH_PORTS] = '{20'h050, 20'h040};
localparam int S2_RING_MAX_MBS = 8;
localparam int S2_HOST_PART = 0;

// 0.889 beats per cycle is 25.6 GB/s at 450 MHz
localparam int S2_PACE_FULL = 889;

logic [31:0] s2_seq[STASH_PORTS][PORT_CHANNELS];
bit s2_running[STASH_PORTS];

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------

// Both record rings, then a ring of `mbs` MiB for each port in a window of
// its own, with channels 0 to `channels` - 1 of each port enabled
task automatic s2_setup(int mbs, int policy[STASH_PORTS], int channels);
  for (int port = 0; port < STASH_PORTS; port++) begin
    dt_set_window(S2_WIN_RING[port], st_ring_win_ctrl(S2_RING[port], 1'b0, S2_RING_PART[port]),
                  S2_RING_MB[port], S2_RING_MB[port] + 20'(S2_RING_MAX_MBS - 1),
                  S2_RING_MB[port] + ST_REMAP_OFFSET);
  end
  st_setup_both(1'b0);
  for (int port = 0; port < STASH_PORTS; port++) begin
    st_port_ring(port, S2_RING[port], S2_RING_MB[port], mbs, policy[port],
                 8'((1 << channels) - 1));
    for (int c = 0; c < channels; c++) begin
      s2_seq[port][c] = (32'(port) << 28) | (32'(c) << 24);
      st_channel(PORT_CHANNELS * port + c, s2_seq[port][c], 1'b1);
    end
  end
endtask

function automatic void s2_set_pace(int port, int unsigned pace);
  if (port == 0) u_stash.set_pace(pace);
  else u_stash1.set_pace(pace);
endfunction

// Cycles in which a port has a beat waiting and TREADY low, counted at the
// ports themselves. The BFM's own count starts with its next beat, so a port
// that never takes one again would count nothing there.
bit     s2_stall_on[STASH_PORTS];
longint s2_stall_cycles[STASH_PORTS];
longint s2_stall_first[STASH_PORTS];

always @(posedge clk) begin
  for (int port = 0; port < STASH_PORTS; port++) begin
    if (s2_stall_on[port] && rst_n && stash_tvalid[port] && !stash_tready[port]) begin
      if (s2_stall_first[port] < 0) s2_stall_first[port] = cycle;
      s2_stall_cycles[port]++;
    end
  end
end

function automatic void s2_count_stalls(int port, bit on);
  s2_stall_on[port]     = on;
  s2_stall_cycles[port] = 0;
  s2_stall_first[port]  = -1;
endfunction

function automatic longint s2_stalls(int port, output longint first);
  first = s2_stall_first[port];
  return s2_stall_cycles[port];
endfunction

// ----------------------------------------------------------------------------
// Traffic
// ----------------------------------------------------------------------------

// Bursts of `bytes` on channel 0 of the port, `ahead` queued in its source,
// while its flag is up
task automatic s2_stream(int port, int bytes, int ahead);
  while (s2_running[port]) begin
    while (st_port_pending(port) < ahead) begin
      st_port_send(port, st_burst(0, s2_seq[port][0], bytes));
      s2_seq[port][0]++;
    end
    @(posedge clk);
  end
endtask

// Beats taken from the port and the cycles from the first to the last of
// them, over the bursts whose first beat came at or after `start`
function automatic void s2_rate(int port, longint start, output longint beats,
                                output longint cycles);
  longint first = -1;
  longint last = -1;
  beats = 0;
  if (port == 0) begin
    foreach (u_stash.sent[i]) begin
      if (u_stash.sent[i].t_first < start) continue;
      if (first < 0) first = u_stash.sent[i].t_first;
      last = u_stash.sent[i].t_last;
      beats += u_stash.sent[i].data.size();
    end
  end else begin
    foreach (u_stash1.sent[i]) begin
      if (u_stash1.sent[i].t_first < start) continue;
      if (first < 0) first = u_stash1.sent[i].t_first;
      last = u_stash1.sent[i].t_last;
      beats += u_stash1.sent[i].data.size();
    end
  end
  cycles = (first < 0) ? 0 : last - first + 1;
endfunction

// Random 64-byte reads of the host window at 40% of each host port, a read
// of two beats every five cycles, while the flag is up
bit s2_hosts_on = 1'b0;

task automatic s2_hosts_start();
  s2_hosts_on = 1'b1;
  for (int h = 0; h < HOSTS; h++) begin
    automatic int host = h;
    fork
      while (s2_hosts_on) begin
        st_host_traffic(host, 1, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hF_FFFF, 1, 5);
      end
    join_none
  end
endtask

task automatic s2_hosts_stop();
  s2_hosts_on = 1'b0;
  hosts_wait_idle(50_000);
endtask

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------

// Every record of the port against the model
task automatic s2_check_records(int port, string what);
  int checked;
  int count;
  checked = rc_records_checked;
  count  = hly_model_stash_port_count(port);
  if (count == 0) begin
    tb_fail($sformatf("%s: no burst of port %0d reached the model", what, port));
    return;
  end
  rc_port_check_records(port, 0, count - 1, $sformatf("%s port %0d", what, port));
  if (rc_records_checked - checked != count) begin
    tb_fail($sformatf("%s: %0d of %0d records of port %0d compared", what,
                      rc_records_checked - checked, count, port));
  end
endtask

// Every burst of the port was stored, so none was lost to a full ring or
// its decision
task automatic s2_check_stored(int port, string what);
  int lost = 0;
  for (int index = 0; index < hly_model_stash_port_count(port); index++) begin
    if (hly_model_stash_port_field(port, index, FIELD_STORED) != 1) begin
      lost++;
      if (lost <= 4) begin
        tb_fail($sformatf("%s: burst %0d of port %0d not stored (class %0d reason %0d)", what,
                          index, port, hly_model_stash_port_field(port, index, FIELD_CLASS),
                          hly_model_stash_port_field(port, index, FIELD_REASON)));
      end
    end
  end
  if (lost != 0) tb_fail($sformatf("%s: %0d bursts of port %0d not stored", what, lost, port));
endtask

// The error log of two ports: its count exactly, and its first entry one
// that some source logged, because the order of the two ports' first
// errors is not visible
task automatic s2_check_errlog(string what);
  logic [31:0] info;
  logic [31:0] count;
  logic [31:0] causes;
  logic err;
  wait_cycles(20);
  u_apb.read(16'h030, info, err);
  u_apb.read(16'h03C, count, err);
  if (count !== 32'(hly_model_stash_errlog(3))) begin
    tb_fail($sformatf("%s: ERRLOG_COUNT 0x%08h, expected 0x%08h", what, count,
                      hly_model_stash_errlog(3)));
  end
  if (hly_model_stash_errlog(3) == 0) begin
    if (info[31] !== 1'b0) tb_fail($sformatf("%s: ERRLOG_INFO 0x%08h with no error", what, info));
  end else begin
    causes = 32'(hly_model_stash_log_causes_of(int'(info[11:8])));
    if (info[31] !== 1'b1 || causes[info[4:0]] !== 1'b1) begin
      tb_fail($sformatf("%s: ERRLOG_INFO 0x%08h names no logged error", what, info));
    end
  end
endtask
