# Sign-off hook of laypnr: opens, dead ends and rings found by metal alone
puts $signoff "== wiring =="
puts $signoff "wiring faults [check_wiring]"
