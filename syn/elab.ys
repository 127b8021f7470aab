# Structural checks of the elaborated design, after read_slang
hierarchy -check -top vrx_top
proc
flatten
opt
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_SR_*
select -assert-none t:$adff t:$adffe t:$aldff t:$aldffe t:$dffsr t:$dffsre
stat
