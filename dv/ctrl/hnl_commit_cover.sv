// Commit and profile cover points

module hnl_commit_cover
  import hnl_pkg::*;
  import hnl_ctrl_pkg::*;
(
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input hnl_commit_state_e                     commit_state_r,
    input logic              [COMMIT_ERROR_W-1:0] check_error_r,
    input hnl_profile_t                          shadow_r
);

  logic commit_post;

  assign commit_post = i_rst_n && (commit_state_r == COMMIT_POST);

  // Result of every commit
  covergroup commit_code_cg;
    code: coverpoint check_error_r {
      bins ok = {COMMIT_OK};
      bins err_k = {COMMIT_ERR_K};
      bins err_m = {COMMIT_ERR_M};
      bins err_j = {COMMIT_ERR_J};
      bins err_msc = {COMMIT_ERR_MSC};
      bins err_w = {COMMIT_ERR_W};
      bins err_t = {COMMIT_ERR_T};
      bins err_wt = {COMMIT_ERR_WT};
      bins err_t_subblock = {COMMIT_ERR_T_SUBBLOCK};
      bins err_iv = {COMMIT_ERR_IV};
      bins err_ih = {COMMIT_ERR_IH};
      bins err_min_sweeps = {COMMIT_ERR_MIN_SWEEPS};
      bins err_punct_period = {COMMIT_ERR_PUNCT_PERIOD};
      bins err_crc_len = {COMMIT_ERR_CRC_LEN};
      bins err_tap_range = {COMMIT_ERR_TAP_RANGE};
      bins err_tap_repeat = {COMMIT_ERR_TAP_REPEAT};
      bins err_perm_range = {COMMIT_ERR_PERM_RANGE};
      bins err_perm_bank = {COMMIT_ERR_PERM_BANK};
      bins err_perm_bijection = {COMMIT_ERR_PERM_BIJECTION};
    }
  endgroup

  // Fields of accepted profiles at their limits
  covergroup profile_commit_cg with function sample (hnl_profile_t profile);
    `include "hnl_profile_limit_points.svh"
    min_sweeps_min: coverpoint profile.min_sweeps {bins at_limit = {1};}
    min_sweeps_max: coverpoint (profile.min_sweeps == profile.ih) {bins at_limit = {1'b1};}
    offset: coverpoint profile.offset {bins min = {0}; bins max = {4'hF};}
    scale: coverpoint profile.scale {bins min = {0}; bins max = {5'h1F};}
  endgroup

  commit_code_cg commit_code = new();
  profile_commit_cg profile_commit = new();

  // Sample at the end of each commit
  always @(posedge i_clk) begin
    if (commit_post) begin
      commit_code.sample();
      if (check_error_r == COMMIT_OK) begin
        profile_commit.sample(shadow_r);
      end
    end
  end

endmodule

bind hnl_profile_store hnl_commit_cover u_commit_cover (.*);
