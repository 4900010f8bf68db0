module csh_cover_sync
  import csh_pkg::*;
  import csh_dump_mgr_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 declare_i,
    input logic                 lost_i,
    input sync_mode_e           mode_i,
    input logic                 pol_i,
    input logic [SEC_IDX_W-1:0] position_i,
    input logic [SEC_IDX_W-1:0] gidx_i,
    input logic [SEC_IDX_W-1:0] len_m1_i
);

  // the replica's secondary index runs from 0 at the channel's first period, so a signal that
  // starts mid-sequence is declared at a position other than the replica's index
  logic mid_sequence;

  assign mid_sequence = position_i != gidx_i && position_i <= len_m1_i;

  // hits of each cover point
  int unsigned secondary_sync_mid_inverted_hits = 0;
  int unsigned secondary_sync_upright_hits = 0;
  int unsigned bit_sync_declared_hits = 0;
  int unsigned sync_lost_hits = 0;

  SecondarySyncMidInverted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      declare_i && mode_i == SyncSecondary && pol_i && mid_sequence)
      secondary_sync_mid_inverted_hits++;

  SecondarySyncUpright :
  cover property (@(posedge clk_i) disable iff (!rst_ni) declare_i && mode_i == SyncSecondary && !pol_i)
      secondary_sync_upright_hits++;

  BitSyncDeclared :
  cover property (@(posedge clk_i) disable iff (!rst_ni) declare_i && mode_i == SyncBit)
      bit_sync_declared_hits++;

  SyncLost : cover property (@(posedge clk_i) disable iff (!rst_ni) lost_i) sync_lost_hits++;

  final begin
    $display("cover: csh_cover_sync.SecondarySyncMidInverted %0d %m", secondary_sync_mid_inverted_hits);
    $display("cover: csh_cover_sync.SecondarySyncUpright %0d %m", secondary_sync_upright_hits);
    $display("cover: csh_cover_sync.BitSyncDeclared %0d %m", bit_sync_declared_hits);
    $display("cover: csh_cover_sync.SyncLost %0d %m", sync_lost_hits);
  end

endmodule

bind csh_dump_sync csh_cover_sync u_cover_sync (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .declare_i (s4_valid_q && s4_declare),
    .lost_i    (s4_valid_q && s4_lost),
    .mode_i    (s4_ctx_q.cfg.mode),
    .pol_i     (s4_state.pol),
    .position_i(s4_position_q),
    .gidx_i    (s4_ctx_q.gidx),
    .len_m1_i  (s4_ctx_q.cfg.len_m1)
);
