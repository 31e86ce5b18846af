# Elaboration check of the shipped build
read_slang --ignore-assertions -D SYNTHESIS -f rtl/scv_demod.f --top scv_demod
hierarchy -check -top scv_demod
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
tee -o build/elab/stat.txt stat
