bind aw_gap_slots aw_gap_slots_chk #(
    .NG(NG)
) u_aw_gap_slots_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .open_slot  (open_slot),
    .retry_slot (retry_slot),
    .slot_valid (valid_q),
    .slot_owed  (owed_q),
    .slot_first (first_q),
    .slot_oldest(slot_oldest),
    .owed_oldest(owed_oldest),
    .older      ({older_q[7], older_q[6], older_q[5], older_q[4],
                  older_q[3], older_q[2], older_q[1], older_q[0]})
);
