[gold]
read_slang -DSYNTHESIS --top wac_ingest_framer +incdir+gold/rtl gold/rtl/wac_pkg.sv gold/rtl/wac_ingest_opener.sv gold/rtl/wac_ingest_framer.sv
prep -top wac_ingest_framer

[gate]
read_slang -DSYNTHESIS --top wac_ingest_framer +incdir+gate/rtl gate/rtl/wac_pkg.sv gate/rtl/wac_ingest_opener.sv gate/rtl/wac_ingest_framer.sv
prep -top wac_ingest_framer

[collect *]
# The share-end outputs of the links share nets, so they are proved as one partition.
group end_*

[strategy sat]
use sat
depth 5
