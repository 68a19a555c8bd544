# Mutant m059 against the unmutated fetch pointers of the FTQ
# The two selects differ only when the response pointer and the flush tail have the same age,
# and then both name the same block ID. The ages are left unmatched, so that the select is
# proved together with the subtractions that form them.

[gold]
read_slang --ignore-assertions -f gold.f --top ol_ftq_fetch
prep -top ol_ftq_fetch

[gate]
read_slang --ignore-assertions -f gate.f --top ol_ftq_fetch
prep -top ol_ftq_fetch

[match ol_ftq_fetch]
gold-nomatch rsp_age
gold-nomatch flush_tail_age

[strategy sat]
use sat
depth 5
