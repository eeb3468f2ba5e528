TESTS += risk_pipe_directed risk_pipe_random risk_pipe_load

risk_pipe_directed_F := dv/unit/risk_pipe/files.f
risk_pipe_directed_TOP := tb_risk_pipe
risk_pipe_directed_DUT := aw_ord_parse aw_risk_pipe aw_risk_gate aw_risk_out aw_risk_ser aw_exe_parse aw_credit_expo aw_credit_rate
risk_pipe_directed_SEEDS := 1 2 3
risk_pipe_directed_ARGS := +TEST=directed

risk_pipe_random_F := dv/unit/risk_pipe/files.f
risk_pipe_random_TOP := tb_risk_pipe
risk_pipe_random_DUT := aw_ord_parse aw_risk_pipe aw_risk_gate aw_risk_out aw_risk_ser aw_exe_parse aw_credit_expo aw_credit_rate
risk_pipe_random_SEEDS := 1 2 3 4 5 6 7 8 9 10
risk_pipe_random_ARGS := +TEST=random

risk_pipe_load_F := dv/unit/risk_pipe/files.f
risk_pipe_load_TOP := tb_risk_pipe
risk_pipe_load_DUT := aw_ord_parse aw_risk_pipe aw_risk_gate aw_risk_out aw_risk_ser aw_exe_parse aw_credit_expo aw_credit_rate
risk_pipe_load_SEEDS := 1 2
risk_pipe_load_ARGS := +TEST=load

TESTS += risk_pipe_credit risk_pipe_reports

risk_pipe_credit_F := dv/unit/risk_pipe/files.f
risk_pipe_credit_TOP := tb_risk_pipe
risk_pipe_credit_DUT := $(risk_pipe_directed_DUT)
risk_pipe_credit_SEEDS := 1 2 3
risk_pipe_credit_ARGS := +TEST=credit

risk_pipe_reports_F := dv/unit/risk_pipe/files.f
risk_pipe_reports_TOP := tb_risk_pipe
risk_pipe_reports_DUT := $(risk_pipe_directed_DUT)
risk_pipe_reports_SEEDS := 1 2 3 4
risk_pipe_reports_ARGS := +TEST=reports
