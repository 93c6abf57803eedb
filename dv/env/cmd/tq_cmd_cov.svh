// FUNCTIONAL COVERAGE OF THE COMMAND PATH
class tq_cmd_cov;

  // passed commands on the PHY lanes
  covergroup cg_pass with function sample(int cls, int slot, int rank);
    cp_cls: coverpoint cls {
      bins cls[] = {[1:15]};
    }
    cp_slot: coverpoint slot {
      bins slot[] = {[0:7]};
    }
    cp_rank: coverpoint rank {
      bins rank[] = {[0:3]};
    }
    x_cls_slot_rank: cross cp_cls, cp_slot, cp_rank;
  endgroup

  // outcome of every candidate, by position: outcome * 4 + position, possible pairs only
  covergroup cg_outcome with function sample(int outcome_pos);
    cp_outcome_pos: coverpoint outcome_pos {
      bins pass[] = {[OUT_PASS*4:OUT_PASS*4+3]};
      bins held[] = {[OUT_HELD*4:OUT_HELD*4+3]};
      bins order[] = {[OUT_ORDER*4+1:OUT_ORDER*4+3]};
      bins width[] = {[OUT_WIDTH*4+2:OUT_WIDTH*4+3]};
      bins timing[] = {[OUT_TIMING*4:OUT_TIMING*4+3]};
      bins reset[] = {[OUT_RESET*4:OUT_RESET*4+3]};
    }
  endgroup

  // activate in slot 0 after an activate in slot 7 of the previous offer
  covergroup cg_act_pair with function sample(int kind);
    cp_kind: coverpoint kind {
      bins same_rank_after_pass_timing = {0};
      bins same_rank_after_leave_timing = {1};
      bins same_bank_after_leave_held = {2};
      bins other_rank_after_leave = {3};
      bins other_subchannel_pass = {4};
    }
  endgroup

  // holds, their renewal, width drops and which positions pass in a full offer
  covergroup cg_hold with function sample(int renewed, int width_drops, int full_mask);
    cp_renewed: coverpoint renewed {
      bins none = {0};
      bins fresh = {1};
      bins renewed = {2};
    }
    cp_width: coverpoint width_drops {
      bins drops[] = {[0:2]};
    }
    cp_full_mask: coverpoint full_mask {
      bins mask[] = {0, 1, 2, 3, 4, 5, 6, 8, 9, 10, 12};
    }
  endgroup

  // exempt classes that passed
  covergroup cg_exempt with function sample(int cls);
    cp_exempt: coverpoint cls {
      bins pre_pb = {CLS_PRE_PB};
      bins pre_sb = {CLS_PRE_SB};
      bins pre_ab = {CLS_PRE_AB};
      bins ref_ab = {CLS_REF_AB};
      bins ref_sb = {CLS_REF_SB};
      bins rfm_ab = {CLS_RFM_AB};
      bins rfm_sb = {CLS_RFM_SB};
      bins mode = {CLS_MODE};
      bins pde = {CLS_PDE};
      bins sre = {CLS_SRE};
      bins exit_nop = {CLS_EXIT};
      bins unknown = {CLS_UNKNOWN};
    }
  endgroup

  // reset points
  covergroup cg_reset with function sample(int in_flight, int length, int offer_at_release);
    cp_in_flight: coverpoint in_flight {
      bins idle = {0};
      bins few = {[1:4]};
      bins many = {[5:8]};
      bins full = {[9:24]};
    }
    cp_length: coverpoint length {
      bins one = {1};
      bins short_reset = {[2:8]};
      bins long_reset = {[9:$]};
    }
    cp_release: coverpoint offer_at_release {
      bins none = {0};
      bins offered = {[1:8]};
    }
  endgroup

  // outcomes as the scheduler sees them
  covergroup cg_sched with function sample(int pos, int accepted, int offers, int cls);
    cp_pos: coverpoint pos {
      bins pos[] = {[0:3]};
    }
    cp_accepted: coverpoint accepted {
      bins left = {0};
      bins passed = {1};
    }
    cp_offers: coverpoint offers {
      bins first = {1};
      bins second = {2};
      bins more = {[3:$]};
    }
    cp_cls: coverpoint cls {
      bins cls[] = {[1:15]};
    }
    x_pos_accepted: cross cp_pos, cp_accepted;
    x_replay_cls: cross cp_offers, cp_cls;
  endgroup

  function new();
    cg_pass = new();
    cg_outcome = new();
    cg_act_pair = new();
    cg_hold = new();
    cg_exempt = new();
    cg_reset = new();
    cg_sched = new();
  endfunction
endclass

// FUNCTIONAL COVERAGE OF THE TENANT BUDGETS
// Sampled inside the design by tq_tenant_cov_probe (dv/cov), because the permits, the demand and
// the ramped limits never reach the ports.
class tq_tenant_cov;

  // permit of a tenant in one subchannel and that tenant's demand in the offer it was given for,
  // while the tenant mode is set
  covergroup cg_tenant_permit with function sample(int subch, int allow, int demand);
    cp_subch: coverpoint subch {
      bins subch[] = {[0:1]};
    }
    cp_allow: coverpoint allow {
      bins allow[] = {[0:2]};
    }
    cp_demand: coverpoint demand {
      bins demand[] = {[0:2]};
    }
    x_subch_allow_demand: cross cp_subch, cp_allow, cp_demand;
  endgroup

  // withheld flags of the subchannels, shared by the channel split and every tenant split
  covergroup cg_tenant_flag with function sample(int state);
    cp_state: coverpoint state {
      bins neither = {0};
      bins one_0 = {1};
      bins one_1 = {2};
      bins both_same_cycle = {3};
      bins older_0 = {4};
      bins older_1 = {5};
    }
  endgroup

  // commits, limits and ramps of the tenants
  covergroup cg_tenant_event with function sample(int kind);
    cp_kind: coverpoint kind {
      bins gained_class = {0};
      bins at_limit = {1};
      bins ramp_rise = {2};
      bins ramp_after_gain = {3};
    }
  endgroup

  function new();
    cg_tenant_permit = new();
    cg_tenant_flag = new();
    cg_tenant_event = new();
  endfunction
endclass
