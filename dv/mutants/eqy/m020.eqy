# Mutant m020 against the unmutated return stack
# The fill vector differs by the record that the S3 or flush write of the same cycle overwrites,
# so it is left unmatched and the records are compared instead.

[gold]
read_slang --ignore-assertions -f gold.f --top ol_ras
prep -top ol_ras

[gate]
read_slang --ignore-assertions -f gate.f --top ol_ras
prep -top ol_ras

[match ol_ras]
gold-nomatch fill*

[strategy sat]
use sat
depth 5
