// In-flight (SQID, CID) key table

module bnv_key_table
  import bnv_pkg::*;
#(
    parameter  int unsigned SETS  = 1024,
    parameter  int unsigned WAYS  = 8,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W = $clog2(WAYS)
) (
    input logic clk,
    input logic rst_n,
    input logic i_clear,

    // Set read for a new command
    input logic i_read,
    input logic [QID_W-1:0] i_read_sqid,
    input logic [CID_W-1:0] i_read_cid,

    // Check of the command whose set was read last
    input logic [QID_W-1:0] i_check_sqid,
    input logic [CID_W-1:0] i_check_cid,
    output logic o_conflict,
    output logic o_full,
    output logic [SET_W-1:0] o_set,
    output logic [WAY_W-1:0] o_way,
    input logic i_insert,
    input logic [TAG_W-1:0] i_insert_tag,

    // Release of a completed command
    input logic i_release,
    input logic [SET_W-1:0] i_release_set,
    input logic [WAY_W-1:0] i_release_way,

    // Abort lookup, which the caller never requests together with a read or an insert
    input logic i_abort_read,
    input logic [QID_W-1:0] i_abort_sqid,
    input logic [CID_W-1:0] i_abort_cid,
    output logic o_abort_hit,
    output logic [TAG_W-1:0] o_abort_tag
);

  localparam int unsigned KEY_W = QID_W + CID_W;
  localparam int unsigned ENTRY_W = KEY_W + TAG_W;
  localparam int unsigned LINE_W = ENTRY_W * WAYS;

  logic [  WAYS-1:0] release_valid;
  logic [  WAYS-1:0] abort_valid;
  logic [ SET_W-1:0] abort_set;
  logic              abort_fresh_r;
  logic [ SET_W-1:0] abort_set_r;
  logic [ KEY_W-1:0] abort_key_r;
  logic [  WAYS-1:0] abort_match;
  logic [ WAY_W-1:0] abort_way;
  logic [LINE_W-1:0] ram_rdata;
  logic              fresh_r;
  logic [LINE_W-1:0] line_r;
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] line_new;
  logic [ SET_W-1:0] read_set;
  logic [ SET_W-1:0] check_set;
  logic [ KEY_W-1:0] check_key;
  logic [  WAYS-1:0] set_valid;
  logic [  WAYS-1:0] match;
  logic              free_any;
  logic [ WAY_W-1:0] free_way;

  // Fold the CID into a set index and spread the SQID over its top and bottom bits. Hosts
  // tend to use small CIDs on every queue, and this gives each set an equal share of them.
  function automatic logic [SET_W-1:0] set_hash(logic [QID_W-1:0] sqid, logic [CID_W-1:0] cid);
    logic [2*SET_W-1:0] folded;
    logic [  SET_W-1:0] spread;
    folded = (2 * SET_W)'(cid);
    spread = (SET_W'(sqid[3:0]) << (SET_W - 4)) ^ SET_W'(sqid[QID_W-1:4]);
    return folded[SET_W-1:0] ^ folded[2*SET_W-1:SET_W] ^ spread;
  endfunction

  assign read_set  = set_hash(i_read_sqid, i_read_cid);
  assign abort_set = set_hash(i_abort_sqid, i_abort_cid);
  assign check_set = set_hash(i_check_sqid, i_check_cid);
  assign check_key = {i_check_sqid, i_check_cid};

  bnv_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(LINE_W)
  ) u_keys (
      .clk    (clk),
      .i_we   (i_insert),
      .i_waddr(check_set),
      .i_wdata(line_new),
      .i_re   (i_read || i_abort_read),
      .i_raddr(i_abort_read ? abort_set : read_set),
      .o_rdata(ram_rdata)
  );



  // Hold the read line while the command waits. The caller never reads a set in the cycle
  // it inserts, so the line is never stale.
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      fresh_r <= 1'b0;
    end else begin
      fresh_r <= i_read;
    end
  end

  always_ff @(posedge clk) begin
    if (fresh_r) begin
      line_r <= ram_rdata;
    end
  end

  assign line = fresh_r ? ram_rdata : line_r;

  // Compare every way and find a free one
  always_comb begin
    free_any = 1'b0;
    free_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      match[w] = set_valid[w] && (line[w*ENTRY_W+:KEY_W] == check_key);
      if (!set_valid[w]) begin
        free_any = 1'b1;
        free_way = WAY_W'(w);
      end
    end
  end

  assign o_conflict = |match;
  assign o_full = !o_conflict && !free_any;
  assign o_set = check_set;
  assign o_way = free_way;

  // Place the key in the free way
  always_comb begin
    line_new = line;
    line_new[free_way*ENTRY_W+:ENTRY_W] = {i_insert_tag, check_key};
  end

  // Set and clear valid bits, all cleared at once by a controller reset. Each way is one
  // packed vector, so synthesis keeps them as flops instead of inferring a memory.
  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic [SETS-1:0] valid_r;

    always_ff @(posedge clk) begin
      if (!rst_n || i_clear) begin
        valid_r <= '0;
      end else begin
        if (i_insert && (free_way == WAY_W'(w))) begin
          valid_r[check_set] <= 1'b1;
        end
        if (i_release && (i_release_way == WAY_W'(w))) begin
          valid_r[i_release_set] <= 1'b0;
        end
      end
    end

    assign set_valid[w]     = valid_r[check_set];
    assign release_valid[w] = valid_r[i_release_set];
    assign abort_valid[w]   = valid_r[abort_set_r];
  end

  // Compare the Abort key with the set read in the previous cycle. A way released now
  // counts as gone, because its tag may be handed out again next cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      abort_fresh_r <= 1'b0;
    end else begin
      abort_fresh_r <= i_abort_read;
    end
  end

  always_ff @(posedge clk) begin
    if (i_abort_read) begin
      abort_set_r <= abort_set;
      abort_key_r <= {i_abort_sqid, i_abort_cid};
    end
  end

  always_comb begin
    abort_way = '0;
    for (int w = 0; w < WAYS; w++) begin
      abort_match[w] = abort_valid[w] && (ram_rdata[w*ENTRY_W+:KEY_W] == abort_key_r) &&
                       !(i_release && (i_release_set == abort_set_r) &&
                         (i_release_way == WAY_W'(w)));
      if (abort_match[w]) begin
        abort_way = WAY_W'(w);
      end
    end
  end

  assign o_abort_hit = abort_fresh_r && (abort_match != '0);
  assign o_abort_tag = ram_rdata[abort_way*ENTRY_W+KEY_W+:TAG_W];

`ifndef SYNTHESIS
  a_insert_free :
  assert property (@(posedge clk) disable iff (!rst_n) i_insert |-> !o_conflict && !o_full);
  a_release_valid :
  assert property (@(posedge clk) disable iff (!rst_n) i_release |-> release_valid[i_release_way]);
  a_release_not_insert :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_release && i_insert |->
                   !(i_release_set == check_set && i_release_way == free_way));
  a_no_read_on_insert :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_read && i_insert));
  a_abort_alone :
  assert property (@(posedge clk) disable iff (!rst_n) i_abort_read |-> !i_read && !i_insert);
  a_abort_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) abort_fresh_r |-> $onehot0(abort_match));
  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match));
`endif

endmodule
