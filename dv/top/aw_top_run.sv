task automatic aw_run_test(string name, aw_env env);
  aw_test t;
  case (name)
    "smoke": begin
      aw_test_smoke x = new(env);
      t = x;
    end
    "apb_regs": begin
      aw_test_apb_regs x = new(env);
      t = x;
    end
    "order_rate": begin
      aw_test_order_rate x = new(env);
      t = x;
    end
    "order_rate_feed": begin
      aw_test_order_rate_feed x = new(env);
      t = x;
    end
    "order_gate": begin
      aw_test_order_gate x = new(env);
      t = x;
    end
    "kills": begin
      aw_test_kills x = new(env);
      t = x;
    end
    "backpressure": begin
      aw_test_backpressure x = new(env);
      t = x;
    end
    "reset_mid": begin
      aw_test_reset_mid x = new(env);
      t = x;
    end
    "credit": begin
      aw_test_credit x = new(env);
      t = x;
    end
    "rate": begin
      aw_test_rate x = new(env);
      t = x;
    end
    "auto_kill": begin
      aw_test_auto_kill x = new(env);
      t = x;
    end
    "pin_busy": begin
      aw_test_pin_busy x = new(env);
      t = x;
    end
    "pin_states": begin
      aw_test_pin_states x = new(env);
      t = x;
    end
    "quote_status": begin
      aw_test_quote_status x = new(env);
      t = x;
    end
    "reject_pairs": begin
      aw_test_reject_pairs x = new(env);
      t = x;
    end
    "reset_access": begin
      aw_test_reset_access x = new(env);
      t = x;
    end
    "events": begin
      aw_test_events x = new(env);
      t = x;
    end
    "recovery": begin
      aw_test_recovery x = new(env);
      t = x;
    end
    "resync_popped": begin
      aw_test_resync_popped x = new(env);
      t = x;
    end
    "ptp_step": begin
      aw_test_ptp_step x = new(env);
      t = x;
    end
    "stale": begin
      aw_test_stale x = new(env);
      t = x;
    end
    "claim_gap_large": begin
      aw_test_claim_gap_large x = new(env);
      t = x;
    end
    "claim_review": begin
      aw_test_claim_review x = new(env);
      t = x;
    end
    "claim_lead_lost": begin
      aw_test_claim_lead_lost x = new(env);
      t = x;
    end
    "claim_reorder": begin
      aw_test_claim_reorder x = new(env);
      t = x;
    end
    "claim_low_reorder": begin
      aw_test_claim_low_reorder x = new(env);
      t = x;
    end
    "claim_low_lost": begin
      aw_test_claim_low_lost x = new(env);
      t = x;
    end
    "claim_high_lends": begin
      aw_test_claim_high_lends x = new(env);
      t = x;
    end
    "claim_accept_reach": begin
      aw_test_claim_accept_reach x = new(env);
      t = x;
    end
    "claim_accept_min": begin
      aw_test_claim_accept_min x = new(env);
      t = x;
    end
    "claim_same_low": begin
      aw_test_claim_same_low x = new(env);
      t = x;
    end
    "claim_down_loss": begin
      aw_test_claim_down_loss x = new(env);
      t = x;
    end
    "claim_replaced_low": begin
      aw_test_claim_replaced_low x = new(env);
      t = x;
    end
    "claim_replaced_reach": begin
      aw_test_claim_replaced_reach x = new(env);
      t = x;
    end
    "claim_accept_above": begin
      aw_test_claim_accept_above x = new(env);
      t = x;
    end
    "claim_replaced_aged": begin
      aw_test_claim_replaced_aged x = new(env);
      t = x;
    end
    "claim_replaced_below": begin
      aw_test_claim_replaced_below x = new(env);
      t = x;
    end
    "line_outcomes": begin
      aw_test_line_outcomes x = new(env);
      t = x;
    end
    "no_cell": begin
      aw_test_no_cell x = new(env);
      t = x;
    end
    "cov_overflow": begin
      aw_test_cov_overflow x = new(env);
      t = x;
    end
    "cov_no_slot": begin
      aw_test_cov_no_slot x = new(env);
      t = x;
    end
    "park_stale": begin
      aw_test_park_stale x = new(env);
      t = x;
    end
    "park_full": begin
      aw_test_park_full x = new(env);
      t = x;
    end
    "slot_free": begin
      aw_test_slot_free x = new(env);
      t = x;
    end
    "pin_event_wait": begin
      aw_test_pin_event_wait x = new(env);
      t = x;
    end
    "pin_inst_evt_wait": begin
      aw_test_pin_inst_evt_wait x = new(env, 0);
      t = x;
    end
    "pin_inst_evt_rise": begin
      aw_test_pin_inst_evt_wait x = new(env, 1);
      t = x;
    end
    "kill_inst_events": begin
      aw_test_kill_inst_events x = new(env);
      t = x;
    end
    "kill_inst_stamp_sweep": begin
      aw_test_kill_inst_stamp_sweep x = new(env);
      t = x;
    end
    "kill_inst_stamp_load": begin
      aw_test_kill_inst_stamp_load x = new(env);
      t = x;
    end
    "rx_tagged_min": begin
      aw_test_rx_tagged_min x = new(env);
      t = x;
    end
    default: $fatal(1, "unknown test %s", name);
  endcase
  $display("test %s", name);
  t.run();
endtask
