TESTS += msg_dec_random msg_dec_throughput msg_dec_withdraw msg_dec_packet_rate

msg_dec_random_F := dv/unit/msg_dec/files.f
msg_dec_random_TOP := tb_aw_msg_dec
msg_dec_random_DUT := aw_msg_dec
msg_dec_random_SEEDS := 1 2 3
msg_dec_random_ARGS := +test=random +packets=3000

msg_dec_throughput_F := dv/unit/msg_dec/files.f
msg_dec_throughput_TOP := tb_aw_msg_dec
msg_dec_throughput_DUT := aw_msg_dec
msg_dec_throughput_SEEDS := 1
msg_dec_throughput_ARGS := +test=throughput

msg_dec_withdraw_F := dv/unit/msg_dec/files.f
msg_dec_withdraw_TOP := tb_aw_msg_dec
msg_dec_withdraw_DUT := aw_msg_dec
msg_dec_withdraw_SEEDS := 1 2
msg_dec_withdraw_ARGS := +test=random +packets=2000 +revoke=30

msg_dec_packet_rate_F := dv/unit/msg_dec/files.f
msg_dec_packet_rate_TOP := tb_aw_msg_dec
msg_dec_packet_rate_DUT := aw_msg_dec
msg_dec_packet_rate_SEEDS := 1
msg_dec_packet_rate_ARGS := +test=packet_rate
