	.section .text.start, "ax", @progbits
	.globl _start
_start:
	la	sp, __stack
	call	main

# Linux exit with main's result as the status. No library code runs after main,
# so the stream ends with the program's own last access.
	li	a7, 93
	ecall
1:	j	1b
