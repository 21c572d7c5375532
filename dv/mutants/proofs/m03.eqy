# builds: small large lane1 wide elen32 narrow

[gold]
read_slang -I {gold} {gold}/dvr_body.v --top dvr_body {overrides}
prep -top dvr_body

[gate]
read_slang -I {gate} {gate}/dvr_body.v --top dvr_body {overrides}
prep -top dvr_body

[strategy sat]
use sat
depth 1
