// Cover points of the register block
module bl_csr_pm_cov #(
    parameter int unsigned NUM_PATHS = 8
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_psel,
    input logic                        i_penable,
    input logic                        i_pwrite,
    input logic                 [11:0] i_paddr,
    input logic                 [31:0] i_pwdata,
    input logic                 [ 3:0] i_pstrb,
    input logic                        o_pready,
    input bl_pkg::cfg_t                o_cfg,
    input bl_pkg::cmd_t                o_cmd,
    input bl_pkg::rsz_status_t         i_rsz_status,
    input bl_pkg::auto_status_t        i_auto_status
);
  import bl_pkg::*;

  localparam logic [MAX_PATHS-1:0] PATH_MASK = MAX_PATHS'((1 << NUM_PATHS) - 1);

  // Nothing counts before the first reset edge, nor at the edge after it.
  logic [1:0] reset_seen_r;
  logic       counting;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || reset_seen_r[0]) reset_seen_r <= {reset_seen_r[0], 1'b1};
  end

  assign counting = i_rst_n && reset_seen_r[1];

  // Shadow update of a completed automatic shrink, seen in the active copy one cycle later
  logic                 done_r;
  logic [  SLOTS_W-1:0] done_slots_r;
  logic [MAX_PATHS-1:0] done_members_r;
  logic                 done_par_en_r;

  always_ff @(posedge i_clk) begin
    done_r         <= i_auto_status.evt_done;
    done_slots_r   <= i_auto_status.slots;
    done_members_r <= i_rsz_status.tx_members & PATH_MASK;
    done_par_en_r  <= i_rsz_status.tx_parity.valid;
  end

  csr_auto_update: cover property (@(posedge i_clk) disable iff (!counting)
      done_r && o_cfg.slots == done_slots_r && o_cfg.tx_members == done_members_r &&
      o_cfg.tx_parity.valid == done_par_en_r);

  // APB writes that meet the update at the same edge: shadow TX_CONT or TX_PATHS, and a commit
  logic write;

  assign write = i_psel && i_penable && i_pwrite && o_pready;

  csr_auto_update_shadow_write: cover property (@(posedge i_clk) disable iff (!counting)
      i_auto_status.evt_done && write && i_pstrb != '0 &&
      (i_paddr == 12'h100 || i_paddr == 12'h104));
  csr_auto_update_commit_write: cover property (@(posedge i_clk) disable iff (!counting)
      i_auto_status.evt_done && write && i_paddr == 12'h014 && i_pstrb[0] && i_pwdata[0]);

  // The commit pulse of the cycle of the update still carries the old target
  csr_auto_update_commit_pulse: cover property (@(posedge i_clk) disable iff (!counting)
      i_auto_status.evt_done && o_cmd.commit);
endmodule

bind bl_csr_pm bl_csr_pm_cov #(.NUM_PATHS(NUM_PATHS)) u_csr_pm_cov (.*);
