module tb_ldpc (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        fr_valid,
    input  logic [31:0] fr_data,
    input  logic [21:0] fr_sb,
    input  logic [35:0] fr_desc,
    input  logic        llr_tvalid,
    input  logic        llr_tready,
    input  logic [31:0] llr_tdata,
    input  logic [ 3:0] llr_tkeep,
    input  logic        llr_tlast,
    input  logic [15:0] llr_tuser,
    input  logic        rllr_tvalid,
    input  logic        rllr_tready,
    input  logic [31:0] rllr_tdata,
    input  logic [ 3:0] rllr_tkeep,
    input  logic        rllr_tlast,
    input  logic [15:0] rllr_tuser,
    output logic        ext_tvalid,
    input  logic        ext_tready,
    output logic [31:0] ext_tdata,
    output logic [ 3:0] ext_tkeep,
    output logic        ext_tlast,
    output logic [15:0] ext_tuser,
    output logic        rllr_hold,
    output logic        llr_hold,
    input  logic        llr_overflow,
    input  logic        replay_end,
    input  logic        llr_drop,
    input  logic [ 7:0] llr_drop_tag,
    input  logic        apb_done,
    input  logic        apb_write,
    input  logic [11:0] apb_addr,
    input  logic [31:0] apb_wdata,
    input  logic [31:0] apb_rdata
);

  import "DPI-C" function int rp_begin(
    input string path,
    input int    seed
  );
  import "DPI-C" function int rp_enabled();
  import "DPI-C" function void rp_fr(
    input int     data,
    input int     sb,
    input longint desc
  );
  import "DPI-C" function void rp_line_beat(
    input int data,
    input int keep,
    input int last,
    input int user
  );
  import "DPI-C" function void rp_replay_beat(
    input int data,
    input int keep,
    input int last,
    input int user
  );
  import "DPI-C" function void rp_tick();
  import "DPI-C" function void rp_ext_cycle(
    input  int rst_n,
    input  int tready,
    output int valid,
    output int data,
    output int keep,
    output int last,
    output int user
  );
  import "DPI-C" function void rp_apb(
    input int write,
    input int addr,
    input int data
  );
  import "DPI-C" function int rp_pending();
  import "DPI-C" function int rp_rllr_hold();
  import "DPI-C" function int rp_llr_hold();
  import "DPI-C" function void rp_llr_overflow();
  import "DPI-C" function void rp_replay_end();
  import "DPI-C" function void rp_llr_drop(input int tag);
  import "DPI-C" function int rp_end();

  int  watchdog = 20000;
  int  idle = 0;
  int  hangs = 0;
  bit  active = 1'b0;
  bit  started = 1'b0;

  initial begin
    string path;
    int seed;
    seed = 1;
    ext_tvalid = 1'b0;
    ext_tdata  = '0;
    ext_tkeep  = 4'hf;
    ext_tlast  = 1'b0;
    ext_tuser  = '0;
    rllr_hold  = 1'b0;
    llr_hold   = 1'b0;
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("ldpc_seed=%d", seed));
    if ($value$plusargs("case=%s", path)) begin
      if (rp_begin(path, seed) != 0) $fatal(1, "decoder model: case %s has a replay line it cannot read", path);
      active  = rp_enabled() != 0;
      started = 1'b1;
    end
  end

  // observed streams, every cycle
  always @(posedge clk) begin
    if (started) begin
      rp_tick();
      if (rst_n && fr_valid) rp_fr(int'(fr_data), int'(fr_sb), longint'(fr_desc));
      if (rst_n && llr_tvalid && llr_tready)
        rp_line_beat(int'(llr_tdata), int'(llr_tkeep), int'(llr_tlast), int'(llr_tuser));
      if (rst_n && rllr_tvalid && rllr_tready)
        rp_replay_beat(int'(rllr_tdata), int'(rllr_tkeep), int'(rllr_tlast), int'(rllr_tuser));
      if (rst_n && llr_overflow) rp_llr_overflow();
      if (rst_n && replay_end) rp_replay_end();
      if (rst_n && llr_drop) rp_llr_drop(int'(llr_drop_tag));
      rllr_hold <= rp_rllr_hold() != 0;
      llr_hold  <= rp_llr_hold() != 0;
      if (apb_done) rp_apb(int'(apb_write), int'(apb_addr), apb_write ? int'(apb_wdata) : int'(apb_rdata));

      // watchdog: work outstanding and no transfer on any stream
      if ((llr_tvalid && llr_tready) || (rllr_tvalid && rllr_tready) || (ext_tvalid && ext_tready) ||
          !rst_n || rp_pending() == 0) begin
        idle = 0;
      end else begin
        idle++;
        if (idle == watchdog) begin
          $error("decoder model: no transfer for %0d cycles with %0d items outstanding", watchdog, rp_pending());
          hangs++;
        end
      end
    end
  end

  // The extrinsic beat is driven in the middle of the cycle from that cycle's reset and tready, which
  // come from registers, so the model can present a beat in the first cycle after the release.
  always @(negedge clk) begin
    int valid, data, keep, last, user;
    if (started) begin
      rp_ext_cycle(int'(rst_n), int'(ext_tready), valid, data, keep, last, user);
      ext_tvalid = valid[0];
      ext_tdata  = data;
      ext_tkeep  = keep[3:0];
      ext_tlast  = last[0];
      ext_tuser  = user[15:0];
    end
  end

  function automatic int report();
    return (started ? rp_end() : 0) + hangs;
  endfunction

endmodule
