hierarchy -check -top clm_pmc

# the frontend drives each undriven net from an x constant through a $buf cell
setundef -anyseq t:$buf
select -assert-none t:$anyseq %co3 w:* %i w:$auto$* %d

proc
check -nolatches -assert
