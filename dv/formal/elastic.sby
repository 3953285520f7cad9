[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top mk_elastic_formal mk_elastic.sv mk_elastic_formal.sv
prep -top mk_elastic_formal

[files]
rtl/itr/mk_elastic.sv
dv/formal/mk_elastic_formal.sv
