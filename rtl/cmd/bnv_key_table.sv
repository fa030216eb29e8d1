// In-flight (SQID, CID) key table

module bnv_key_table
  import bnv_pkg::*;
#(
    parameter  int unsigned SETS  = 1024,
    parameter  int unsigned WAYS  = 8,
    parameter  int unsigned TAGS  = NUM_TAGS,
    localparam int unsigned T_W   = $clog2(TAGS),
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
    input logic [T_W-1:0] i_insert_tag,

    // Release of a completed command
    input logic i_release,
    input logic [SET_W-1:0] i_release_set,
    input logic [WAY_W-1:0] i_release_way,

    // Abort lookup, which the caller never requests together with a read or an insert. The
    // claim is held from a flop for the whole lookup and selects the read address, so that
    // the address pins of every macro are driven early.
    input logic i_abort_claim,
    input logic i_abort_read,
    input logic [QID_W-1:0] i_abort_sqid,
    input logic [CID_W-1:0] i_abort_cid,
    output logic o_abort_hit,
    output logic [TAG_W-1:0] o_abort_tag
);

  localparam int unsigned KEY_W = QID_W + CID_W;
  localparam int unsigned ENTRY_W = KEY_W + T_W;
  localparam int unsigned LINE_W = ENTRY_W * WAYS;

  // Flag RAM shape, the ways of eight sets a row
  localparam int unsigned FLAG_W = 64;
  localparam int unsigned SETS_PER_ROW = FLAG_W / WAYS;
  localparam int unsigned ROW_SEL_W = $clog2(SETS_PER_ROW);
  localparam int unsigned FLAG_ROWS = SETS / SETS_PER_ROW;
  localparam int unsigned FLAG_ROW_W = SET_W - ROW_SEL_W;

  typedef logic [FLAG_ROW_W-1:0] flag_row_t;
  typedef logic [FLAG_W-1:0] flag_word_t;

  logic       [     WAYS-1:0] abort_valid;
  logic       [    SET_W-1:0] abort_set;
  logic                       abort_fresh_r;
  logic       [    SET_W-1:0] abort_set_r;
  logic       [    KEY_W-1:0] abort_key_r;
  logic       [     WAYS-1:0] abort_match;
  logic       [    WAY_W-1:0] abort_way;
  logic       [   LINE_W-1:0] ram_rdata;
  logic                       fresh_r;
  logic       [   LINE_W-1:0] line_r;
  logic       [   LINE_W-1:0] line;
  logic       [   LINE_W-1:0] line_new;
  logic       [    SET_W-1:0] read_set;
  logic       [    SET_W-1:0] check_set;
  logic       [    SET_W-1:0] key_raddr;
  logic                       write_valid_r;
  logic       [    SET_W-1:0] write_set_r;
  logic       [   LINE_W-1:0] write_line_r;
  logic                       forward_r;
  logic       [   LINE_W-1:0] read_line;
  logic       [    KEY_W-1:0] check_key;
  logic       [     WAYS-1:0] set_valid;
  logic       [     WAYS-1:0] match;
  logic                       free_any;
  logic       [    WAY_W-1:0] free_way;

  // Valid bits. A way is valid when its insert flag differs from its release flag, so that
  // inserts and releases each invert a flag of their own RAM and never share a write port.
  logic                       flag_read;
  flag_row_t                  flag_raddr;
  flag_row_t                  check_row;
  flag_row_t                  release_row;
  flag_word_t                 insert_rdata;
  flag_word_t                 insert_word;
  flag_word_t                 insert_wdata;
  logic       [FLAG_ROWS-1:0] insert_fresh_r;
  logic                       insert_fresh_read_r;
  logic                       release_write_r;
  logic       [    SET_W-1:0] release_set_r;
  logic       [    WAY_W-1:0] release_way_r;
  flag_row_t                  release_waddr;
  flag_word_t                 release_rdata;
  flag_word_t                 release_word;
  flag_word_t                 release_wdata;
  logic       [FLAG_ROWS-1:0] release_fresh_r;
  logic                       release_fresh_read_r;
  logic                       release_bypass_r;
  flag_word_t                 release_bypass_data_r;
  flag_word_t                 copy_rdata;
  flag_word_t                 copy_word;
  logic                       copy_fresh_read_r;
  logic                       copy_bypass_r;
  flag_word_t                 copy_bypass_data_r;
  logic       [    SET_W-1:0] flag_set;
  logic       [     WAYS-1:0] insert_bits;
  logic       [     WAYS-1:0] insert_held_r;
  logic       [     WAYS-1:0] release_read_bits;
  logic       [     WAYS-1:0] release_held_r;
  logic       [     WAYS-1:0] release_base;
  logic       [     WAYS-1:0] release_now;
  logic       [     WAYS-1:0] flag_valid;

  // Fold the CID into a set index and spread the SQID over its top and bottom bits. Hosts
  // tend to use small CIDs on every queue, and this gives each set an equal share of them.
  localparam int unsigned CID_CHUNKS = (CID_W + SET_W - 1) / SET_W;

  function automatic logic [SET_W-1:0] set_hash(logic [QID_W-1:0] sqid, logic [CID_W-1:0] cid);
    logic [CID_CHUNKS*SET_W-1:0] padded;
    logic [           SET_W-1:0] folded;
    logic [           SET_W-1:0] spread;
    padded = (CID_CHUNKS * SET_W)'(cid);
    folded = '0;
    for (int chunk = 0; chunk < CID_CHUNKS; chunk++) begin
      folded = folded ^ padded[chunk*SET_W+:SET_W];
    end
    spread = (SET_W'(sqid[3:0]) << (SET_W - 4)) ^ SET_W'(sqid[QID_W-1:4]);
    return folded ^ spread;
  endfunction

  assign read_set  = set_hash(i_read_sqid, i_read_cid);
  assign abort_set = set_hash(i_abort_sqid, i_abort_cid);
  assign check_key = {i_check_sqid, i_check_cid};
  assign key_raddr = i_abort_claim ? abort_set : read_set;

  // Keep the set of the command read last, which the key stage then holds
  always_ff @(posedge clk) begin
    if (i_read) begin
      check_set <= read_set;
    end
  end

  // Write an inserted line one cycle late from flops, because the write data and address
  // reach every macro of the RAM
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= i_insert;
    end
  end

  always_ff @(posedge clk) begin
    if (i_insert) begin
      write_set_r  <= check_set;
      write_line_r <= line_new;
    end
  end

  bnv_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(LINE_W)
  ) u_keys (
      .clk    (clk),
      .i_we   (write_valid_r),
      .i_waddr(write_set_r),
      .i_wdata(write_line_r),
      .i_re   (i_read || i_abort_read),
      .i_raddr(key_raddr),
      .o_rdata(ram_rdata)
  );

  // Forward the line written in the read cycle, which the RAM returns old. The write
  // registers still hold it in the next cycle, because only the key stage inserts.
  always_ff @(posedge clk) begin
    if (i_read || i_abort_read) begin
      forward_r <= write_valid_r && (write_set_r == key_raddr);
    end
  end

  assign read_line = forward_r ? write_line_r : ram_rdata;

  // Hold the read line while the command waits. No set is read while the key stage holds a
  // command, so the line stays current.
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      fresh_r <= 1'b0;
    end else begin
      fresh_r <= i_read;
    end
  end

  always_ff @(posedge clk) begin
    if (fresh_r) begin
      line_r <= read_line;
    end
  end

  assign line = fresh_r ? read_line : line_r;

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

  // Read the insert flags and the copy of the release flags with the line. Neither RAM is
  // read again while the key stage holds a command, so their outputs hold too.
  assign flag_read = i_read || i_abort_read;
  assign flag_raddr = key_raddr[SET_W-1:ROW_SEL_W];
  assign check_row = check_set[SET_W-1:ROW_SEL_W];

  // Invert the insert flag of the way taken. Only the key stage inserts, and the row was read
  // for its own command, so the word is current.
  assign insert_word = insert_fresh_read_r ? insert_rdata : '0;
  assign insert_wdata = insert_word ^ (FLAG_W'(1) << {check_set[ROW_SEL_W-1:0], free_way});

  bnv_ram_1r1w #(
      .DEPTH(FLAG_ROWS),
      .WIDTH(FLAG_W),
      .MACRO(1'b1)
  ) u_insert_flags (
      .clk    (clk),
      .i_we   (i_insert),
      .i_waddr(check_row),
      .i_wdata(insert_wdata),
      .i_re   (flag_read),
      .i_raddr(flag_raddr),
      .o_rdata(insert_rdata)
  );

  // Invert the release flag of a released way, read in the release cycle and written in the
  // next to both copies. A row not written since reset or clear reads as zero in every RAM.
  assign release_row = i_release_set[SET_W-1:ROW_SEL_W];
  assign release_waddr = release_set_r[SET_W-1:ROW_SEL_W];
  assign release_word = release_bypass_r ? release_bypass_data_r :
                        (release_fresh_read_r ? release_rdata : '0);
  assign release_wdata = release_word ^
                         (FLAG_W'(1) << {release_set_r[ROW_SEL_W-1:0], release_way_r});

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      release_write_r <= 1'b0;
    end else begin
      release_write_r <= i_release;
    end
  end

  always_ff @(posedge clk) begin
    if (i_release) begin
      release_set_r <= i_release_set;
      release_way_r <= i_release_way;
      release_fresh_read_r <= release_fresh_r[release_row];
      release_bypass_r <= release_write_r && (release_waddr == release_row);
      release_bypass_data_r <= release_wdata;
    end
  end

  bnv_ram_1r1w #(
      .DEPTH(FLAG_ROWS),
      .WIDTH(FLAG_W),
      .MACRO(1'b1)
  ) u_release_flags (
      .clk    (clk),
      .i_we   (release_write_r),
      .i_waddr(release_waddr),
      .i_wdata(release_wdata),
      .i_re   (i_release),
      .i_raddr(release_row),
      .o_rdata(release_rdata)
  );

  // Keep a second copy of the release flags for the set reads, so that releases keep their
  // own read port
  bnv_ram_1r1w #(
      .DEPTH(FLAG_ROWS),
      .WIDTH(FLAG_W),
      .MACRO(1'b1)
  ) u_release_copy (
      .clk    (clk),
      .i_we   (release_write_r),
      .i_waddr(release_waddr),
      .i_wdata(release_wdata),
      .i_re   (flag_read),
      .i_raddr(flag_raddr),
      .o_rdata(copy_rdata)
  );

  assign copy_word = copy_bypass_r ? copy_bypass_data_r : (copy_fresh_read_r ? copy_rdata : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      insert_fresh_r  <= '0;
      release_fresh_r <= '0;
    end else begin
      if (i_insert) begin
        insert_fresh_r[check_row] <= 1'b1;
      end
      if (release_write_r) begin
        release_fresh_r[release_waddr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flag_read) begin
      insert_fresh_read_r <= insert_fresh_r[flag_raddr];
      copy_fresh_read_r <= release_fresh_r[flag_raddr];
      copy_bypass_r <= release_write_r && (release_waddr == flag_raddr);
      copy_bypass_data_r <= release_wdata;
    end
  end

  // Pick the ways of the set read last, the command's set or the Abort set
  assign flag_set = abort_fresh_r ? abort_set_r : check_set;
  assign insert_bits = insert_word[flag_set[ROW_SEL_W-1:0]*WAYS+:WAYS];
  assign release_read_bits = copy_word[flag_set[ROW_SEL_W-1:0]*WAYS+:WAYS];

  // Follow the releases of the held set. A release takes effect in the cycle after it, as a
  // valid flop cleared by it would, so the flag written in this cycle counts already.
  assign release_base = (fresh_r || abort_fresh_r) ? release_read_bits : release_held_r;

  always_comb begin
    release_now = release_base;
    if (release_write_r && (release_set_r == flag_set)) begin
      release_now[release_way_r] = !release_base[release_way_r];
    end
  end

  always_ff @(posedge clk) begin
    release_held_r <= release_now;
    if (fresh_r) begin
      insert_held_r <= insert_bits;
    end
  end

  assign flag_valid  = (fresh_r || abort_fresh_r ? insert_bits : insert_held_r) ^ release_now;
  assign set_valid   = flag_valid;
  assign abort_valid = flag_valid;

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
      abort_match[w] = abort_valid[w] && (read_line[w*ENTRY_W+:KEY_W] == abort_key_r) &&
                       !(i_release && (i_release_set == abort_set_r) &&
                         (i_release_way == WAY_W'(w)));
      if (abort_match[w]) begin
        abort_way = WAY_W'(w);
      end
    end
  end

  assign o_abort_hit = abort_fresh_r && (abort_match != '0);
  assign o_abort_tag = TAG_W'(read_line[abort_way*ENTRY_W+KEY_W+:T_W]);

`ifndef SYNTHESIS
  // Valid flops of the earlier table, kept in simulation to check the flag RAMs. The held
  // set is followed from its read until the next read or insert.
  logic [WAYS-1:0] valid_mirror_r[SETS];
  logic [LINE_W-1:0] line_mirror_r[SETS];
  logic [SET_W-1:0] mirror_set;
  logic line_current;
  logic track_r;

  always_ff @(posedge clk) begin
    if (i_insert) begin
      line_mirror_r[check_set] <= line_new;
    end
  end

  // Compare every valid way of the set read last with the lines inserted
  assign mirror_set = abort_fresh_r ? abort_set_r : check_set;

  always_comb begin
    line_current = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if (valid_mirror_r[mirror_set][w] &&
          (read_line[w*ENTRY_W+:ENTRY_W] != line_mirror_r[mirror_set][w*ENTRY_W+:ENTRY_W])) begin
        line_current = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      for (int set = 0; set < SETS; set++) begin
        valid_mirror_r[set] <= '0;
      end
      track_r <= 1'b0;
    end else begin
      if (i_insert) begin
        valid_mirror_r[check_set][free_way] <= 1'b1;
      end
      if (i_release) begin
        valid_mirror_r[i_release_set][i_release_way] <= 1'b0;
      end
      if (i_read || i_abort_read || i_insert) begin
        track_r <= 1'b0;
      end else if (fresh_r) begin
        track_r <= 1'b1;
      end
    end
  end

  a_insert_free :
  assert property (@(posedge clk) disable iff (!rst_n) i_insert |-> !o_conflict && !o_full);
  a_release_valid :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   i_release |-> valid_mirror_r[i_release_set][i_release_way]);
  a_set_valid :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   (fresh_r || track_r) && !abort_fresh_r |-> set_valid == valid_mirror_r[check_set]);
  a_line_current :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   fresh_r || abort_fresh_r |-> line_current);
  a_abort_valid :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   abort_fresh_r |-> abort_valid == valid_mirror_r[abort_set_r]);
  a_release_not_insert :
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_release && i_insert |->
                   !(i_release_set == check_set && i_release_way == free_way));
  a_no_read_on_insert :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_read && i_insert));
  a_abort_alone :
  assert property (@(posedge clk) disable iff (!rst_n) i_abort_read |-> !i_read && !i_insert);
  a_abort_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) i_abort_read |-> i_abort_claim);
  a_read_unclaimed :
  assert property (@(posedge clk) disable iff (!rst_n) i_read |-> !i_abort_claim);
  a_check_set :
  assert property (@(posedge clk) disable iff (!rst_n) check_set == set_hash(
      i_check_sqid, i_check_cid
  ) || !(fresh_r || track_r));
  a_abort_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) abort_fresh_r |-> $onehot0(abort_match));
  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match));
`endif

endmodule
