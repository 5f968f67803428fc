module tb_sova;

  localparam int TagW = 8;
  localparam int TableW = 1152;

  import "DPI-C" function int sova_tb_init(
    input int seed,
    input int window_count,
    input int jobs,
    input int corners
  );
  import "DPI-C" function int sova_tb_drive(
    input longint cycle,
    output bit valid,
    output bit first,
    output bit last,
    output bit known,
    output bit [3:0] state,
    output bit [15:0] history,
    output bit [15:0] sample,
    output bit [11:0] prior,
    output bit [1:0] emit,
    output bit [TagW-1:0] tag,
    output bit [TableW-1:0] table_bits
  );
  import "DPI-C" function void sova_tb_check(
    input longint cycle,
    input bit valid,
    input bit first,
    input bit last,
    input bit [1:0] emit,
    input bit [TagW-1:0] tag,
    input bit [11:0] llr,
    input bit [1:0] dec
  );
  import "DPI-C" function int sova_tb_table_job(
    output bit [79:0] p1,
    output bit [79:0] p2,
    output bit [55:0] var_code,
    output bit [ 7:0] g1,
    output bit [ 7:0] g2
  );
  import "DPI-C" function void sova_tb_table_started(input longint cycle);
  import "DPI-C" function void sova_tb_table_done(
    input longint cycle,
    input bit [TableW-1:0] table_bits
  );
  import "DPI-C" function void sova_tb_reset();
  import "DPI-C" function void sova_tb_table_abandon();
  import "DPI-C" function int sova_tb_report();

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;

  logic              in_valid = 1'b0;
  logic              in_first = 1'b0;
  logic              in_last = 1'b0;
  logic              in_known = 1'b0;
  logic [       3:0] in_state = '0;
  logic [      15:0] in_history = '0;
  logic [      15:0] in_sample = '0;
  logic [      11:0] in_prior = '0;
  logic [       1:0] in_emit = '0;
  logic [  TagW-1:0] in_tag = '0;
  logic [TableW-1:0] in_table = '0;
  wire               out_valid;
  wire               out_first;
  wire               out_last;
  wire  [       1:0] out_emit;
  wire  [  TagW-1:0] out_tag;
  wire  [      11:0] out_llr;
  wire  [       1:0] out_dec;

  logic              tab_start = 1'b0;
  wire               tab_busy;
  wire               tab_done;
  logic [      79:0] tab_p1 = '0;
  logic [      79:0] tab_p2 = '0;
  logic [      55:0] tab_var = '0;
  logic [       7:0] tab_g1 = '0;
  logic [       7:0] tab_g2 = '0;
  wire  [TableW-1:0] tab_table;

  wrc_sova_engine #(
      .TAG_W  (TagW),
      .TABLE_W(TableW)
  ) engine (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_first  (in_first),
      .in_last   (in_last),
      .in_known  (in_known),
      .in_state  (in_state),
      .in_history(in_history),
      .in_sample (in_sample),
      .in_prior  (in_prior),
      .in_emit   (in_emit),
      .in_tag    (in_tag),
      .in_table  (in_table),
      .out_valid (out_valid),
      .out_first (out_first),
      .out_last  (out_last),
      .out_emit  (out_emit),
      .out_tag   (out_tag),
      .out_llr   (out_llr),
      .out_dec   (out_dec)
  );

  wrc_sova_tables tables (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (tab_start),
      .busy     (tab_busy),
      .done     (tab_done),
      .np_p1    (tab_p1),
      .np_p2    (tab_p2),
      .np_var   (tab_var),
      .target_g1(tab_g1),
      .target_g2(tab_g2),
      .table_set(tab_table)
  );

  always #1 clk = ~clk;

  longint cycle = 0;
  bit     driving = 1'b0;
  bit     more_pairs = 1'b1;
  bit     more_jobs = 1'b1;
  bit     job_open = 1'b0;
  int     busy_run = 0;
  int     protocol_errors = 0;
  longint reset_at = 6000;
  longint reset_length = 3;

  // engine traffic
  always @(posedge clk) begin
    bit v;
    bit f;
    bit l;
    bit k;
    bit [3:0] s;
    bit [15:0] h;
    bit [15:0] y;
    bit [11:0] p;
    bit [1:0] e;
    bit [TagW-1:0] t;
    bit [TableW-1:0] tb;
    cycle <= cycle + 1;
    if (rst_n)
      sova_tb_check(cycle, out_valid, out_first, out_last, out_emit, out_tag, out_llr, out_dec);

    // reset at start-up and once in mid-window
    rst_n <= cycle + 1 >= 10 && !(cycle + 1 > reset_at && cycle + 1 <= reset_at + reset_length);
    if (cycle + 1 == reset_at + 1) sova_tb_reset();

    if (cycle + 1 > reset_at && cycle + 1 <= reset_at + reset_length) begin
      in_valid <= 1'b0;
    end else if (driving && more_pairs) begin
      more_pairs = sova_tb_drive(cycle + 1, v, f, l, k, s, h, y, p, e, t, tb) != 0;
      in_valid   <= v;
      in_first   <= f;
      in_last    <= l;
      in_known   <= k;
      in_state   <= s;
      in_history <= h;
      in_sample  <= y;
      in_prior   <= p;
      in_emit    <= e;
      in_tag     <= t;
      in_table   <= tb;
    end else begin
      in_valid <= 1'b0;
    end
  end

  // table derivations, with ignored starts and changing inputs while busy
  always @(posedge clk) begin
    bit [79:0] p1;
    bit [79:0] p2;
    bit [55:0] vc;
    bit [ 7:0] g1;
    bit [ 7:0] g2;
    tab_start <= 1'b0;
    if (cycle + 1 == reset_at + 1 && job_open) begin
      sova_tb_table_abandon();
      job_open <= 1'b0;
    end else if (rst_n && driving) begin
      if (tab_done) begin
        sova_tb_table_done(cycle, tab_table);
        if (busy_run != 36) begin
          protocol_errors++;
          $display("sova tb: busy was high for %0d cycles before done, expected 36", busy_run);
        end
        job_open <= 1'b0;
      end
      busy_run <= tab_busy ? busy_run + 1 : 0;
      if (!job_open && !tab_done && more_jobs) begin
        more_jobs = sova_tb_table_job(p1, p2, vc, g1, g2) != 0;
        if (more_jobs) begin
          tab_p1    <= p1;
          tab_p2    <= p2;
          tab_var   <= vc;
          tab_g1    <= g1;
          tab_g2    <= g2;
          tab_start <= 1'b1;
          job_open  <= 1'b1;
          sova_tb_table_started(cycle + 1);
        end
      end else if (job_open && tab_busy) begin
        tab_p1 <= {$urandom, $urandom, $urandom};
        tab_p2 <= {$urandom, $urandom, $urandom};
        tab_var <= {$urandom, $urandom};
        tab_g1 <= 8'($urandom);
        tab_g2 <= 8'($urandom);
        tab_start <= busy_run < 34 && ($urandom % 4) == 0;
      end
    end
  end

  initial begin
    int seed = 1;
    int window_count = 60;
    int jobs = 40;
    int corners = 0;
    int failures;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("windows=%d", window_count));
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("corners=%d", corners));
    void'($urandom(seed));
    void'(sova_tb_init(seed, window_count, jobs, corners));
    repeat (11) @(posedge clk);
    driving <= 1'b1;
    while (more_pairs || more_jobs || job_open) @(posedge clk);
    repeat (8) @(posedge clk);
    failures = sova_tb_report() + protocol_errors;
    if (failures == 0) $display("sova tb: PASS");
    else $display("sova tb: FAIL (%0d failures)", failures);
    $finish;
  end

endmodule
