${CJ_ROOT}/dv/sva/cj_trk_sva.sv
${CJ_ROOT}/dv/sva/cj_cwd_sva.sv
${CJ_ROOT}/dv/sva/cj_axg_sva.sv
${CJ_ROOT}/dv/sva/cj_axs_sva.sv
${CJ_ROOT}/dv/sva/cj_bld_sva.sv
${CJ_ROOT}/dv/sva/cj_pkt_sva.sv
${CJ_ROOT}/dv/sva/cj_prs_sva.sv
${CJ_ROOT}/dv/sva/cj_prs_hold_sva.sv
${CJ_ROOT}/dv/sva/cj_prs_cmq_sva.sv
${CJ_ROOT}/dv/sva/cj_reg_sva.sv
${CJ_ROOT}/dv/sva/cj_sch_sva.sv
${CJ_ROOT}/dv/sva/cj_pob_sva.sv
${CJ_ROOT}/dv/sva/cj_hdlc_sva.sv
${CJ_ROOT}/dv/sva/cj_fcm_sva.sv
${CJ_ROOT}/dv/sva/cj_cover_reg.sv
${CJ_ROOT}/dv/sva/cj_cover_pkt.sv
${CJ_ROOT}/dv/sva/cj_cover_link.sv
${CJ_ROOT}/dv/sva/cj_cover_top.sv
