# Recovery and removal are timed from clock tree synthesis on. The reset net
# has been buffered by repair_design during placement, so its delay is real now
# and the cut the SDC makes for synthesis and placement is removed here.
unset_path_exceptions -to [all_registers -async_pins]
report_checks -path_delay max -to [all_registers -async_pins] -format end
