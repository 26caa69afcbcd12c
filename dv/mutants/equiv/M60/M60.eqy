# M60 adds a seventeenth pass to the loop that fills the copy data of slp_rdo_mem_wr. That
# pass reads a state beyond the beat and writes bits beyond the data word, and both fall
# away in elaboration, so every net is matched by name and each partition is proved alone.

[gold]
read_slang -DSYNTHESIS -I gold gold/slp_pkg.sv gold/slp_rdo_pkg.sv gold/fakeregfile_32x46.sv gold/fakeregfile_128x64.sv gold/slp_ram_2p.sv gold/slp_rdo_mem_age.sv gold/slp_rdo_mem_wr.sv --top slp_rdo_mem_wr
prep -flatten -top slp_rdo_mem_wr

[gate]
read_slang -DSYNTHESIS -I gate gate/slp_pkg.sv gate/slp_rdo_pkg.sv gate/fakeregfile_32x46.sv gate/fakeregfile_128x64.sv gate/slp_ram_2p.sv gate/slp_rdo_mem_age.sv gate/slp_rdo_mem_wr.sv --top slp_rdo_mem_wr
prep -flatten -top slp_rdo_mem_wr

[strategy sat]
use sat
depth 5
