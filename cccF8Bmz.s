	.file	"gft_model.c"
	.text
	.type	crc_hqx, @function
crc_hqx:
.LFB25:
	.cfi_startproc
	testl	%esi, %esi
	jle	.L7
	movq	%rdi, %r8
	movslq	%esi, %rsi
	addq	%rsi, %rdi
	movl	$-1, %eax
	jmp	.L6
.L11:
	addq	$1, %r8
	cmpq	%rdi, %r8
	je	.L10
.L6:
	movzbl	(%r8), %edx
	sall	$8, %edx
	xorl	%edx, %eax
	movl	$8, %ecx
.L5:
	leal	(%rax,%rax), %edx
	xorw	$4129, %dx
	leal	(%rax,%rax), %esi
	testw	%ax, %ax
	movl	%edx, %eax
	cmovns	%esi, %eax
	subl	$1, %ecx
	jne	.L5
	jmp	.L11
.L10:
	ret
.L7:
	movl	$-1, %eax
	ret
	.cfi_endproc
.LFE25:
	.size	crc_hqx, .-crc_hqx
	.type	gate_at, @function
gate_at:
.LFB57:
	.cfi_startproc
	movl	%edi, %r9d
	movq	%rsi, %r8
	movq	%rdx, %rdi
	movslq	%r9d, %rax
	imulq	$10832, %rax, %rax
	leaq	eng(%rip), %rdx
	movl	10824(%rdx,%rax), %esi
	movl	%esi, %eax
	subl	$1, %eax
	js	.L13
	movslq	%r9d, %rdx
	imulq	$1354, %rdx, %rdx
	movslq	%esi, %rcx
	addq	%rcx, %rdx
	leaq	eng(%rip), %rcx
	leaq	(%rcx,%rdx,8), %rdx
.L14:
	movq	10304(%rdx), %rcx
	cmpq	%r8, 8200(%rcx)
	jle	.L45
	subl	$1, %eax
	subq	$8, %rdx
	cmpl	$-1, %eax
	jne	.L14
.L13:
	movabsq	$4611686018427387904, %rax
	testl	%esi, %esi
	je	.L17
	movslq	%r9d, %rax
	imulq	$10832, %rax, %rax
	leaq	eng(%rip), %rdx
	movq	10312(%rdx,%rax), %rax
	movq	8200(%rax), %rax
.L17:
	movq	%rax, (%rdi)
	movl	$65535, %eax
	ret
.L45:
	testl	%eax, %eax
	js	.L13
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	movslq	%eax, %rcx
	movslq	%r9d, %rdx
	imulq	$1354, %rdx, %rdx
	leaq	1288(%rcx,%rdx), %rcx
	leaq	eng(%rip), %rdx
	movq	8(%rdx,%rcx,8), %r10
	addl	$1, %eax
	cmpl	%eax, %esi
	jle	.L19
	cltq
	movslq	%r9d, %r9
	imulq	$1354, %r9, %r9
	leaq	1288(%rax,%r9), %rdx
	leaq	eng(%rip), %rax
	movq	8(%rax,%rdx,8), %rax
	movq	8200(%rax), %r11
	movq	8216(%rax), %rbx
	movq	8208(%r10), %rcx
	movq	8200(%r10), %r12
	movq	%r8, %rsi
	subq	%r12, %rsi
	movq	%rsi, %rax
	cqto
	idivq	%rcx
	movq	%rax, %r9
	testq	%rdx, %rdx
	je	.L20
.L30:
	xorq	%rcx, %rsi
	shrq	$63, %rsi
	subq	%rsi, %r9
.L20:
	movq	%r9, %rax
	imulq	%rcx, %rax
	addq	%rax, %r12
	movabsq	$4611686018427387904, %rax
	cmpq	%rax, %r11
	setne	%dl
	testq	%r9, %r9
	setg	%al
	testb	%al, %dl
	je	.L21
	cmpq	%r11, %r12
	jge	.L21
	leaq	(%r12,%rcx), %rax
	cmpq	%r11, %rax
	jle	.L21
	movq	%r11, %rax
	subq	%r12, %rax
	cmpq	%rbx, %rax
	jge	.L21
	movq	%r11, (%rdi)
	movl	(%r10), %edi
	testl	%edi, %edi
	jle	.L33
	movq	8208(%r10), %r8
	movslq	%edi, %rdi
	movl	$0, %eax
	movl	$0, %ecx
	movl	$0, %edx
.L23:
	movl	%ecx, %esi
	movl	%eax, %ecx
	cmpq	%r8, %rdx
	jge	.L22
	movl	4100(%r10,%rax,4), %esi
	addq	%rsi, %rdx
	addq	$1, %rax
	cmpq	%rax, %rdi
	jne	.L23
	movl	%ecx, %esi
.L22:
	movslq	%esi, %rsi
	movl	4(%r10,%rsi,4), %eax
	jmp	.L12
.L46:
	movabsq	$4611686018427387904, %r11
	movl	$0, %ebx
	jmp	.L30
.L33:
	movl	$0, %esi
	jmp	.L22
.L47:
	movslq	%esi, %rsi
	movl	4(%r10,%rsi,4), %eax
	addq	%r12, %rdx
	jmp	.L27
.L39:
	movl	$65535, %eax
	testl	%esi, %esi
	js	.L24
	movslq	%esi, %rsi
	movl	4(%r10,%rsi,4), %eax
.L24:
	leaq	(%rcx,%r12), %rdx
.L27:
	cmpq	%r11, %rdx
	cmovg	%r11, %rdx
	movq	%rdx, (%rdi)
.L12:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L34:
	.cfi_restore_state
	movl	$65535, %eax
	jmp	.L24
.L19:
	movq	8208(%r10), %rcx
	movq	8200(%r10), %r12
	movq	%r8, %rsi
	subq	%r12, %rsi
	movq	%rsi, %rax
	cqto
	idivq	%rcx
	movq	%rax, %r9
	testq	%rdx, %rdx
	jne	.L46
	imulq	%rcx, %rax
	addq	%rax, %r12
	movabsq	$4611686018427387904, %r11
.L21:
	subq	%r12, %r8
	movl	(%r10), %ebx
	testl	%ebx, %ebx
	jle	.L34
	testq	%rcx, %rcx
	jle	.L34
	leaq	4100(%r10), %r9
	movl	$0, %esi
	movl	$0, %eax
	leal	-1(%rbx), %r13d
	movq	%rcx, %rbp
.L28:
	movl	(%r9), %edx
	addq	%rdx, %rax
	cmpq	%rcx, %rax
	movq	%rcx, %rdx
	cmovle	%rax, %rdx
	cmpl	%r13d, %esi
	cmove	%rbp, %rdx
	cmpq	%rdx, %r8
	jl	.L47
	leal	1(%rsi), %edx
	addq	$4, %r9
	cmpl	%ebx, %edx
	jge	.L39
	cmpq	%rcx, %rax
	jge	.L39
	movl	%edx, %esi
	jmp	.L28
	.cfi_endproc
.LFE57:
	.size	gate_at, .-gate_at
	.type	first_closed, @function
first_closed:
.LFB58:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$16, %rsp
	.cfi_def_cfa_offset 72
	movabsq	$4611686018427387904, %rbx
	cmpq	%rcx, %rdx
	jg	.L48
	movl	%edi, %r13d
	movq	%rcx, %r12
	movl	$1, %r14d
	movl	%esi, %ecx
	sall	%cl, %r14d
	movq	%rdx, %rbx
	movl	$0, %ebp
	leaq	8(%rsp), %r15
	jmp	.L51
.L50:
	movq	8(%rsp), %rbx
	addl	$1, %ebp
	cmpl	$99999, %ebp
	jg	.L54
	cmpq	%rbx, %r12
	jl	.L54
.L51:
	movq	%r15, %rdx
	movq	%rbx, %rsi
	movl	%r13d, %edi
	call	gate_at
	testl	%r14d, %eax
	je	.L48
	cmpq	%rbx, 8(%rsp)
	jg	.L50
	addq	$1, %rbx
	movq	%rbx, 8(%rsp)
	jmp	.L50
.L54:
	movabsq	$4611686018427387904, %rbx
.L48:
	movq	%rbx, %rax
	addq	$16, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE58:
	.size	first_closed, .-first_closed
	.type	earliest_fit, @function
earliest_fit:
.LFB59:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movl	%edi, %r12d
	movl	%esi, 4(%rsp)
	movq	%rcx, 8(%rsp)
	movq	%r8, 16(%rsp)
	movl	$1, %r14d
	movl	%esi, %ecx
	sall	%cl, %r14d
	movq	%rdx, %rbx
	movl	$100000, %ebp
	leaq	32(%rsp), %r15
	movabsq	$10000000000, %rax
	leaq	(%rdx,%rax), %r13
	jmp	.L62
.L58:
	cmpq	%rbx, 32(%rsp)
	jg	.L61
	addq	$1, %rbx
	movq	%rbx, 32(%rsp)
.L61:
	movq	32(%rsp), %rbx
.L60:
	cmpq	%rbx, %r13
	jl	.L63
	subl	$1, %ebp
	je	.L66
.L62:
	movq	%r15, %rdx
	movq	%rbx, %rsi
	movl	%r12d, %edi
	call	gate_at
	testl	%eax, %r14d
	je	.L58
	movq	16(%rsp), %rax
	addq	%rbx, %rax
	movq	8(%rsp), %rsi
	leaq	25(%rsi,%rax), %rcx
	movq	%rbx, %rdx
	movl	4(%rsp), %esi
	movl	%r12d, %edi
	call	first_closed
	movabsq	$4611686018427387904, %rdi
	cmpq	%rdi, %rax
	je	.L57
	movq	%rax, %rbx
	jmp	.L60
.L66:
	movabsq	$4611686018427387904, %rbx
	jmp	.L57
.L63:
	movabsq	$4611686018427387904, %rbx
.L57:
	movq	%rbx, %rax
	addq	$40, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE59:
	.size	earliest_fit, .-earliest_fit
	.type	hash_key, @function
hash_key:
.LFB62:
	.cfi_startproc
	movq	%rdx, %rax
	movl	$40, %ecx
.L68:
	movq	%rdi, %r8
	shrq	%cl, %r8
	movb	%r8b, (%rax)
	subl	$8, %ecx
	addq	$1, %rax
	cmpl	$-8, %ecx
	jne	.L68
	movl	%esi, %eax
	sarl	$8, %eax
	andl	$15, %eax
	movb	%al, 6(%rdx)
	movb	%sil, 7(%rdx)
	ret
	.cfi_endproc
.LFE62:
	.size	hash_key, .-hash_key
	.type	port_up_mask, @function
port_up_mask:
.LFB69:
	.cfi_startproc
	movl	np(%rip), %esi
	testl	%esi, %esi
	js	.L74
	leaq	port(%rip), %rax
	addl	$1, %esi
	movl	$0, %ecx
	movl	$0, %edi
	movl	$1, %r8d
	jmp	.L73
.L72:
	addl	$1, %ecx
	addq	$304, %rax
	cmpl	%esi, %ecx
	je	.L70
.L73:
	movl	(%rax), %edx
	testb	$1, %dl
	je	.L72
	testb	$2, %dl
	jne	.L72
	movl	%r8d, %edx
	sall	%cl, %edx
	orl	%edx, %edi
	jmp	.L72
.L74:
	movl	$0, %edi
.L70:
	movl	%edi, %eax
	ret
	.cfi_endproc
.LFE69:
	.size	port_up_mask, .-port_up_mask
	.type	count, @function
count:
.LFB74:
	.cfi_startproc
	testl	%edi, %edi
	js	.L76
	cmpl	%edi, np(%rip)
	jl	.L76
	cmpl	$31, %esi
	jle	.L78
.L76:
	ret
.L78:
	leaq	port(%rip), %rcx
	movslq	%esi, %rsi
	movslq	%edi, %rdi
	leaq	(%rdi,%rdi,8), %rax
	addq	%rax, %rax
	leaq	(%rax,%rdi), %r8
	leaq	4(%rsi,%r8,2), %r8
	addq	8(%rcx,%r8,8), %rdx
	movq	%rdx, 8(%rcx,%r8,8)
	jmp	.L76
	.cfi_endproc
.LFE74:
	.size	count, .-count
	.type	count_drop, @function
count_drop:
.LFB75:
	.cfi_startproc
	addl	$16, %esi
	movl	$1, %edx
	call	count
	ret
	.cfi_endproc
.LFE75:
	.size	count_drop, .-count_drop
	.type	shared_pool, @function
shared_pool:
.LFB83:
	.cfi_startproc
	movl	sw_cells(%rip), %edi
	andl	$2047, %edi
	movl	ncls(%rip), %edx
	testl	%edx, %edx
	jle	.L84
	leaq	cells_cls(%rip), %rax
	movslq	%edx, %rdx
	leaq	(%rax,%rdx,4), %r8
	movl	$0, %ecx
.L83:
	movl	(%rax), %esi
	movl	%esi, %edx
	subl	%edi, %edx
	addl	%ecx, %edx
	cmpl	%edi, %esi
	cmovg	%edx, %ecx
	addq	$4, %rax
	cmpq	%r8, %rax
	jne	.L83
.L80:
	movl	%ecx, %eax
	ret
.L84:
	movl	$0, %ecx
	jmp	.L80
	.cfi_endproc
.LFE83:
	.size	shared_pool, .-shared_pool
	.type	cells_release, @function
cells_release:
.LFB88:
	.cfi_startproc
	leaq	cells_port(%rip), %rax
	movslq	%edi, %rdi
	subl	%edx, (%rax,%rdi,4)
	addl	%edx, cells_free(%rip)
	testl	%ecx, %ecx
	je	.L86
	leaq	cells_cls(%rip), %rax
	movslq	%esi, %rsi
	subl	%edx, (%rax,%rsi,4)
.L86:
	ret
	.cfi_endproc
.LFE88:
	.size	cells_release, .-cells_release
	.type	adm_copy_gone, @function
adm_copy_gone:
.LFB90:
	.cfi_startproc
	movl	40(%rdi), %eax
	testl	%eax, %eax
	js	.L92
	movl	(%rdi), %esi
	movl	4(%rdi), %ecx
	movslq	%ecx, %rdx
	movslq	%esi, %r8
	leaq	(%rdx,%r8,8), %r8
	leaq	qcount(%rip), %rdx
	movl	(%rdx,%r8,4), %edx
	testl	%edx, %edx
	jle	.L90
	subl	$1, %edx
	leaq	qcount(%rip), %rcx
	movl	%edx, (%rcx,%r8,4)
.L90:
	movl	$-1, 40(%rdi)
	leaq	crecs(%rip), %rdi
	movslq	%eax, %rsi
	leaq	(%rsi,%rsi), %rcx
	leaq	(%rcx,%rsi), %rdx
	movl	20(%rdi,%rdx,8), %edx
	subl	$1, %edx
	addq	%rsi, %rcx
	movl	%edx, 20(%rdi,%rcx,8)
	testl	%edx, %edx
	je	.L95
.L92:
	ret
.L95:
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %r12
	movq	%rsi, %rbp
	leaq	(%rsi,%rsi), %rbx
	movq	%rcx, %rax
	movl	16(%rdi,%rcx,8), %ecx
	movl	12(%rdi,%rax,8), %edx
	movl	8(%rdi,%rax,8), %esi
	movl	4(%rdi,%rax,8), %edi
	call	cells_release
	addq	%rbp, %rbx
	movl	$0, (%r12,%rbx,8)
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE90:
	.size	adm_copy_gone, .-adm_copy_gone
	.type	ptp_fields, @function
ptp_fields:
.LFB98:
	.cfi_startproc
	movq	%rcx, %r8
	movl	$12, %eax
	cmpl	$17, %esi
	jle	.L97
	cmpb	$-127, 12(%rdi)
	je	.L107
.L97:
	leal	7(%rax), %ecx
	cmpl	%esi, %ecx
	jge	.L98
	movslq	%eax, %r9
	cmpb	$-15, (%rdi,%r9)
	je	.L108
.L98:
	leal	33(%rax), %r9d
	movl	$0, %ecx
	cmpl	%esi, %r9d
	jge	.L96
	cltq
	cmpb	$-120, (%rdi,%rax)
	jne	.L96
	cmpb	$-9, 1(%rdi,%rax)
	jne	.L96
	movzbl	2(%rdi,%rax), %ecx
	andl	$15, %ecx
	movl	%ecx, (%rdx)
	movzbl	32(%rdi,%rax), %edx
	sall	$8, %edx
	movzbl	33(%rdi,%rax), %eax
	orl	%edx, %eax
	movl	%eax, (%r8)
	movl	$1, %ecx
.L96:
	movl	%ecx, %eax
	ret
.L107:
	cmpb	$1, 13(%rdi)
	sbbl	%eax, %eax
	andl	$4, %eax
	addl	$12, %eax
	jmp	.L97
.L108:
	movl	$0, %ecx
	cmpb	$-63, 1(%rdi,%r9)
	jne	.L96
	addl	$6, %eax
	jmp	.L98
	.cfi_endproc
.LFE98:
	.size	ptp_fields, .-ptp_fields
	.type	frer_class_at, @function
frer_class_at:
.LFB106:
	.cfi_startproc
	movl	32(%rdi), %eax
	testl	%eax, %eax
	jne	.L112
	movl	16(%rdi), %r8d
	movl	%esi, %ecx
	subw	36(%rdi), %cx
	movswl	%cx, %ecx
	subw	40(%rdi), %si
	movswl	%si, %esi
	movl	%r8d, %r9d
	negl	%r9d
	cmpl	%ecx, %r9d
	jge	.L113
	testl	%edx, %edx
	je	.L115
	cmpl	%esi, %r8d
	jle	.L114
.L115:
	testl	%ecx, %ecx
	jle	.L116
.L109:
	ret
.L116:
	negl	%ecx
	movq	48(%rdi), %rax
	shrq	%cl, %rax
	andl	$1, %eax
	ret
.L112:
	movl	$0, %eax
	ret
.L113:
	movl	$2, %eax
	ret
.L114:
	movl	$2, %eax
	jmp	.L109
	.cfi_endproc
.LFE106:
	.size	frer_class_at, .-frer_class_at
	.type	frer_commit, @function
frer_commit:
.LFB108:
	.cfi_startproc
	movq	%rdi, %rax
	movl	16(%rdi), %ecx
	movl	36(%rdi), %r8d
	movq	$-1, %rdi
	cmpl	$63, %ecx
	jg	.L118
	movl	$1, %edi
	salq	%cl, %rdi
	subq	$1, %rdi
.L118:
	addq	$1, 56(%rax)
	cmpl	$0, 32(%rax)
	jne	.L132
	movl	%esi, %edx
	subl	%r8d, %edx
	movswl	%dx, %r8d
	cmpw	$1, %dx
	je	.L121
	addq	$1, 72(%rax)
	testl	%r8d, %r8d
	jg	.L121
	negl	%ecx
	cmpl	%r8d, %ecx
	jge	.L128
	movl	%r8d, %ecx
	negl	%ecx
	movl	$1, %edx
	salq	%cl, %rdx
	orq	%rdx, 48(%rax)
	ret
.L132:
	movl	%esi, 36(%rax)
	movq	$1, 48(%rax)
	movl	$0, 32(%rax)
	ret
.L121:
	cmpl	%r8d, %ecx
	movl	%r8d, %r11d
	cmovle	%ecx, %r11d
	testl	%r11d, %r11d
	jle	.L123
	movq	48(%rax), %r10
	leal	-1(%rcx), %edx
	movl	%edx, %r9d
	subl	%r11d, %r9d
	jmp	.L125
.L124:
	subl	$1, %edx
	cmpl	%r9d, %edx
	je	.L123
.L125:
	btq	%rdx, %r10
	jc	.L124
	addq	$1, 88(%rax)
	jmp	.L124
.L123:
	cmpl	%r8d, %ecx
	jge	.L126
	movl	%r8d, %edx
	subl	%ecx, %edx
	movslq	%edx, %rdx
	addq	%rdx, 88(%rax)
.L126:
	movl	$0, %edx
	cmpl	$63, %r8d
	jg	.L127
	movq	48(%rax), %rdx
	movl	%r8d, %ecx
	salq	%cl, %rdx
.L127:
	orq	$1, %rdx
	andq	%rdi, %rdx
	movq	%rdx, 48(%rax)
	movl	%esi, 36(%rax)
	ret
.L128:
	movq	88(%rax), %rdx
	testq	%rdx, %rdx
	je	.L117
	subq	$1, %rdx
	movq	%rdx, 88(%rax)
.L117:
	ret
	.cfi_endproc
.LFE108:
	.size	frer_commit, .-frer_commit
	.type	frer_get, @function
frer_get:
.LFB109:
	.cfi_startproc
	movslq	%edi, %rdi
	leaq	frer(%rip), %rax
	movq	(%rax,%rdi,8), %rdx
	movl	$0, %eax
	testq	%rdx, %rdx
	je	.L133
	movslq	%esi, %rsi
	movq	56(%rdx,%rsi,8), %rax
.L133:
	ret
	.cfi_endproc
.LFE109:
	.size	frer_get, .-frer_get
	.type	frer_add, @function
frer_add:
.LFB110:
	.cfi_startproc
	movslq	%edi, %rdi
	leaq	frer(%rip), %rax
	movq	(%rax,%rdi,8), %rax
	testq	%rax, %rax
	je	.L136
	movslq	%esi, %rsi
	addq	$1, 56(%rax,%rsi,8)
.L136:
	ret
	.cfi_endproc
.LFE110:
	.size	frer_add, .-frer_add
	.type	next_event, @function
next_event:
.LFB118:
	.cfi_startproc
	cmpl	$0, 48(%rdi)
	je	.L151
	cmpl	$0, 148(%rdi)
	je	.L141
	movl	ninfl(%rip), %edx
	testl	%edx, %edx
	jle	.L143
	leaq	infl(%rip), %rax
	movslq	%edx, %rdx
	leaq	(%rdx,%rdx,2), %rdx
	salq	$6, %rdx
	addq	%rax, %rdx
	jmp	.L145
.L151:
	movq	24(%rdi), %rax
	ret
.L141:
	movq	32(%rdi), %rax
	ret
.L144:
	addq	$192, %rax
	cmpq	%rdx, %rax
	je	.L143
.L145:
	cmpq	%rdi, %rax
	je	.L144
	movl	152(%rdi), %esi
	cmpl	%esi, (%rax)
	jne	.L144
	movl	156(%rdi), %esi
	cmpl	%esi, 4(%rax)
	jne	.L144
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movq	%rax, %rdi
	call	next_event
	addq	$1, %rax
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
.L143:
	movq	32(%rdi), %rax
	ret
	.cfi_endproc
.LFE118:
	.size	next_event, .-next_event
	.type	words_closed, @function
words_closed:
.LFB133:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$8, %rsp
	.cfi_def_cfa_offset 64
	movl	%esi, 4(%rsp)
	movslq	%edi, %rdx
	leaq	obs_nw(%rip), %rax
	movl	(%rax,%rdx,4), %edx
	movabsq	$4611686018427387904, %rbp
	testl	%edx, %edx
	jle	.L152
	movl	%edi, %r13d
	movslq	%edi, %rax
	imulq	$4456, %rax, %rbx
	leaq	obs_t(%rip), %rcx
	addq	%rcx, %rbx
	imulq	$2228, %rax, %r12
	leaq	obs_n(%rip), %rsi
	addq	%rsi, %r12
	imulq	$557, %rax, %rax
	movslq	%edx, %rdx
	addq	%rdx, %rax
	leaq	(%rcx,%rax,8), %r15
	movq	%rbp, %r14
.L154:
	movq	(%rbx), %rbp
	leaq	13(%rbp), %rdx
	movl	(%r12), %eax
	sall	$3, %eax
	cltq
	leaq	-13(%rbp,%rax), %rcx
	cmpq	%rdx, %rcx
	cmovl	%rdx, %rcx
	movl	4(%rsp), %esi
	movl	%r13d, %edi
	call	first_closed
	cmpq	%r14, %rax
	jne	.L152
	addq	$8, %rbx
	addq	$4, %r12
	cmpq	%r15, %rbx
	jne	.L154
	movq	%rax, %rbp
.L152:
	movq	%rbp, %rax
	addq	$8, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE133:
	.size	words_closed, .-words_closed
	.type	ct_queue_sdu, @function
ct_queue_sdu:
.LFB136:
	.cfi_startproc
	movl	%esi, %eax
	shrl	$31, %eax
	addl	%esi, %eax
	sarl	%eax
	cltq
	movslq	%edi, %rdi
	leaq	(%rdi,%rdi,8), %rdx
	leaq	(%rdi,%rdx,2), %rdx
	leaq	4(%rax,%rdx,4), %rdx
	andl	$1, %esi
	movl	%esi, %ecx
	sall	$4, %ecx
	leaq	port(%rip), %rax
	movl	8(%rax,%rdx,4), %eax
	shrl	%cl, %eax
	andl	$2047, %eax
	ret
	.cfi_endproc
.LFE136:
	.size	ct_queue_sdu, .-ct_queue_sdu
	.type	ct_rtag, @function
ct_rtag:
.LFB141:
	.cfi_startproc
	movl	92(%rdi), %eax
	testl	%eax, %eax
	js	.L160
	cltq
	leaq	frer(%rip), %rcx
	movq	(%rcx,%rax,8), %rax
	movl	$0, (%rsi)
	movl	$0, (%rdx)
	testq	%rax, %rax
	je	.L159
	movl	12(%rax), %ecx
	cmpl	$2, %ecx
	je	.L163
	cmpl	$3, %ecx
	jne	.L159
	cmpl	$0, 84(%rdi)
	je	.L159
	cmpl	$0, 20(%rax)
	jne	.L159
	movl	$2, (%rsi)
	ret
.L163:
	cmpl	$0, 108(%rdi)
	js	.L159
	movl	$1, (%rsi)
	movl	108(%rdi), %eax
	movl	%eax, (%rdx)
	ret
.L160:
	movl	$0, (%rsi)
	movl	$0, (%rdx)
.L159:
	ret
	.cfi_endproc
.LFE141:
	.size	ct_rtag, .-ct_rtag
	.type	merge_bits, @function
merge_bits:
.LFB168:
	.cfi_startproc
	movl	%edi, %r9d
	movl	%ecx, %r10d
	movl	$0, %edi
	movl	$0, %r8d
	movl	$255, %r11d
	jmp	.L166
.L165:
	addl	$1, %edi
	cmpl	$4, %edi
	je	.L168
.L166:
	btl	%edi, %edx
	jnc	.L165
	leal	0(,%rdi,8), %ecx
	movl	%r11d, %eax
	sall	%cl, %eax
	orl	%eax, %r8d
	jmp	.L165
.L168:
	movl	%esi, %eax
	xorl	%r9d, %eax
	andl	%r8d, %eax
	xorl	%r9d, %eax
	andl	%r10d, %eax
	ret
	.cfi_endproc
.LFE168:
	.size	merge_bits, .-merge_bits
	.type	push_expected, @function
push_expected:
.LFB102:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movl	%edi, %ebx
	movq	%rsi, %r12
	movslq	%edi, %rax
	leaq	nexp(%rip), %rdx
	movl	(%rdx,%rax,4), %ebp
	leaq	cap_exp(%rip), %rdx
	movl	(%rdx,%rax,4), %eax
	cmpl	%eax, %ebp
	je	.L174
.L170:
	movslq	%ebx, %rbx
	leaq	expq(%rip), %rax
	movq	(%rax,%rbx,8), %rax
	leal	1(%rbp), %ecx
	leaq	nexp(%rip), %rdx
	movl	%ecx, (%rdx,%rbx,4)
	movslq	%ebp, %rbp
	movq	%r12, (%rax,%rbp,8)
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
.L174:
	.cfi_restore_state
	leal	(%rax,%rax), %esi
	testl	%eax, %eax
	movl	$256, %eax
	cmove	%eax, %esi
	movslq	%edi, %r13
	movl	%esi, (%rdx,%r13,4)
	movslq	%esi, %rsi
	salq	$3, %rsi
	leaq	expq(%rip), %r14
	movq	(%r14,%r13,8), %rdi
	call	realloc@PLT
	movq	%rax, (%r14,%r13,8)
	jmp	.L170
	.cfi_endproc
.LFE102:
	.size	push_expected, .-push_expected
	.type	frame_alloc, @function
frame_alloc:
.LFB29:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	nframes(%rip), %ebx
	movl	cap_frames(%rip), %eax
	cmpl	%eax, %ebx
	je	.L180
.L176:
	movslq	%ebx, %rdx
	movq	frames(%rip), %rax
	leaq	(%rax,%rdx,8), %rbp
	movl	$2104, %esi
	movl	$1, %edi
	call	calloc@PLT
	movq	%rax, 0(%rbp)
	leal	1(%rbx), %eax
	movl	%eax, nframes(%rip)
	movl	%ebx, %eax
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L180:
	.cfi_restore_state
	leal	(%rax,%rax), %esi
	testl	%eax, %eax
	movl	$1024, %eax
	cmove	%eax, %esi
	movl	%esi, cap_frames(%rip)
	movslq	%esi, %rsi
	salq	$3, %rsi
	movq	frames(%rip), %rdi
	call	realloc@PLT
	movq	%rax, frames(%rip)
	jmp	.L176
	.cfi_endproc
.LFE29:
	.size	frame_alloc, .-frame_alloc
	.section	.rodata.str1.1,"aMS",@progbits,1
.LC0:
	.string	"libz.so.1"
.LC1:
	.string	"model: FATAL cannot load zlib"
.LC2:
	.string	"crc32"
	.section	.rodata.str1.8,"aMS",@progbits,1
	.align 8
.LC3:
	.string	"model: FATAL zlib has no crc32"
	.text
	.type	zcrc, @function
zcrc:
.LFB24:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbp
	movl	%esi, %ebx
	cmpq	$0, crc_fn(%rip)
	je	.L185
.L182:
	movl	%ebx, %edx
	movq	%rbp, %rsi
	movl	$0, %edi
	call	*crc_fn(%rip)
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L185:
	.cfi_restore_state
	movl	$2, %esi
	leaq	.LC0(%rip), %rdi
	call	dlopen@PLT
	movq	%rax, %rdi
	testq	%rax, %rax
	je	.L186
	leaq	.LC2(%rip), %rsi
	call	dlsym@PLT
	movq	%rax, crc_fn(%rip)
	testq	%rax, %rax
	jne	.L182
	leaq	.LC3(%rip), %rdi
	call	puts@PLT
	movl	$3, %edi
	call	exit@PLT
.L186:
	leaq	.LC1(%rip), %rdi
	call	puts@PLT
	movl	$3, %edi
	call	exit@PLT
	.cfi_endproc
.LFE24:
	.size	zcrc, .-zcrc
	.type	put_fcs, @function
put_fcs:
.LFB26:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbp
	movl	%esi, %ebx
	call	zcrc
	movslq	%ebx, %rsi
	movb	%al, 0(%rbp,%rsi)
	movzbl	%ah, %ecx
	movb	%cl, 1(%rbp,%rsi)
	movl	%eax, %edx
	shrl	$16, %edx
	movb	%dl, 2(%rbp,%rsi)
	shrl	$24, %eax
	movb	%al, 3(%rbp,%rsi)
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE26:
	.size	put_fcs, .-put_fcs
	.type	fcs_ok, @function
fcs_ok:
.LFB27:
	.cfi_startproc
	movl	$0, %eax
	cmpl	$3, %esi
	jg	.L196
	ret
.L196:
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbp
	movl	%esi, %ebx
	leal	-4(%rsi), %esi
	call	zcrc
	movl	%eax, %ecx
	movslq	%ebx, %rbx
	movzbl	-3(%rbp,%rbx), %eax
	sall	$8, %eax
	movzbl	-2(%rbp,%rbx), %edx
	sall	$16, %edx
	orl	%edx, %eax
	movzbl	-4(%rbp,%rbx), %edx
	orl	%edx, %eax
	movzbl	-1(%rbp,%rbx), %edx
	sall	$24, %edx
	orl	%edx, %eax
	cmpl	%ecx, %eax
	sete	%al
	movzbl	%al, %eax
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE27:
	.size	fcs_ok, .-fcs_ok
	.type	rx_error, @function
rx_error:
.LFB114:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	8(%rdi), %eax
	movl	$13, %ebx
	testb	$16, %al
	jne	.L197
	andl	$1, %eax
	movl	%eax, %ebx
	jne	.L200
	movslq	(%rdi), %rdx
	movq	frames(%rip), %rax
	movq	(%rax,%rdx,8), %rdi
	movl	2100(%rdi), %esi
	cmpl	$2000, %esi
	jg	.L201
	cmpl	$63, %esi
	jle	.L202
	call	fcs_ok
	testl	%eax, %eax
	movl	$9, %eax
	cmove	%eax, %ebx
.L197:
	movl	%ebx, %eax
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L200:
	.cfi_restore_state
	movl	$12, %ebx
	jmp	.L197
.L201:
	movl	$11, %ebx
	jmp	.L197
.L202:
	movl	$10, %ebx
	jmp	.L197
	.cfi_endproc
.LFE114:
	.size	rx_error, .-rx_error
	.type	edit_copy, @function
edit_copy:
.LFB103:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%esi, %r9d
	movq	%rdx, %rbx
	movl	%ecx, %edx
	movslq	(%rdi), %rcx
	movq	frames(%rip), %rax
	movq	(%rax,%rcx,8), %rsi
	movl	2100(%rsi), %eax
	leal	-4(%rax), %ebp
	movq	(%rsi), %rax
	movq	%rax, (%rbx)
	movl	8(%rsi), %eax
	movl	%eax, 8(%rbx)
	cmpl	$1, 80(%rdi)
	sbbl	%eax, %eax
	andl	$-4, %eax
	addl	$16, %eax
	leal	5(%rax), %ecx
	movl	$0, %r10d
	cmpl	%ebp, %ecx
	jge	.L207
	movslq	%eax, %rcx
	cmpb	$-15, (%rsi,%rcx)
	je	.L219
.L207:
	movslq	76(%rdi), %r11
	leaq	vlan_untag(%rip), %rcx
	movl	(%rcx,%r11,4), %ecx
	movl	$12, %r12d
	btl	%r9d, %ecx
	jc	.L208
	movb	$-127, 12(%rbx)
	movb	$0, 13(%rbx)
	movl	68(%rdi), %ecx
	sall	$5, %ecx
	movl	72(%rdi), %r9d
	sall	$4, %r9d
	orl	%r9d, %ecx
	movl	76(%rdi), %r9d
	sarl	$8, %r9d
	andl	$15, %r9d
	orl	%r9d, %ecx
	movb	%cl, 14(%rbx)
	movl	76(%rdi), %ecx
	movb	%cl, 15(%rbx)
	movl	$16, %r12d
.L208:
	cmpl	$1, %edx
	je	.L220
	cmpl	$2, %edx
	jne	.L210
	leal	6(%rax), %edx
	testl	%r10d, %r10d
	cmovne	%edx, %eax
.L210:
	subl	%eax, %ebp
	movslq	%r12d, %rdi
	addq	%rbx, %rdi
	movslq	%ebp, %rdx
	cltq
	addq	%rax, %rsi
	call	memcpy@PLT
	addl	%r12d, %ebp
	cmpl	$59, %ebp
	jg	.L211
	movslq	%ebp, %rdx
	leaq	(%rbx,%rdx), %rax
	leaq	1(%rbx,%rdx), %rdx
	movl	$59, %ecx
	subl	%ebp, %ecx
	addq	%rcx, %rdx
.L212:
	movb	$0, (%rax)
	addq	$1, %rax
	cmpq	%rdx, %rax
	jne	.L212
	movl	$60, %ebp
.L211:
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	put_fcs
	leal	4(%rbp), %eax
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L219:
	.cfi_restore_state
	cmpb	$-63, 1(%rsi,%rcx)
	sete	%r10b
	movzbl	%r10b, %r10d
	jmp	.L207
.L220:
	movslq	%r12d, %rdx
	movb	$-15, (%rbx,%rdx)
	leal	1(%r12), %edx
	movslq	%edx, %rdx
	movb	$-63, (%rbx,%rdx)
	leal	2(%r12), %edx
	movslq	%edx, %rdx
	movb	$0, (%rbx,%rdx)
	leal	3(%r12), %edx
	movslq	%edx, %rdx
	movb	$0, (%rbx,%rdx)
	leal	5(%r12), %edi
	leal	4(%r12), %ecx
	movslq	%ecx, %rcx
	movl	%r8d, %edx
	movzbl	%dh, %edx
	movb	%dl, (%rbx,%rcx)
	addl	$6, %r12d
	movslq	%edi, %rdx
	movb	%r8b, (%rbx,%rdx)
	leal	6(%rax), %edx
	testl	%r10d, %r10d
	cmovne	%edx, %eax
	jmp	.L210
	.cfi_endproc
.LFE103:
	.size	edit_copy, .-edit_copy
	.section	.rodata.str1.1
.LC4:
	.string	"model: "
	.text
	.type	note, @function
note:
.LFB23:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	subq	$208, %rsp
	.cfi_def_cfa_offset 224
	movq	%rdi, %rbx
	movq	%rsi, 40(%rsp)
	movq	%rdx, 48(%rsp)
	movq	%rcx, 56(%rsp)
	movq	%r8, 64(%rsp)
	movq	%r9, 72(%rsp)
	testb	%al, %al
	je	.L224
	movaps	%xmm0, 80(%rsp)
	movaps	%xmm1, 96(%rsp)
	movaps	%xmm2, 112(%rsp)
	movaps	%xmm3, 128(%rsp)
	movaps	%xmm4, 144(%rsp)
	movaps	%xmm5, 160(%rsp)
	movaps	%xmm6, 176(%rsp)
	movaps	%xmm7, 192(%rsp)
.L224:
	cmpl	$0, verbose(%rip)
	jne	.L226
.L221:
	addq	$208, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 16
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
.L226:
	.cfi_restore_state
	leaq	.LC4(%rip), %rdi
	movl	$0, %eax
	call	printf@PLT
	movl	$8, 8(%rsp)
	movl	$48, 12(%rsp)
	leaq	224(%rsp), %rax
	movq	%rax, 16(%rsp)
	leaq	32(%rsp), %rax
	movq	%rax, 24(%rsp)
	leaq	8(%rsp), %rdx
	movq	stdout@GOTPCREL(%rip), %rax
	movq	(%rax), %rdi
	movq	%rbx, %rsi
	call	vfprintf@PLT
	movl	$10, %edi
	call	putchar@PLT
	jmp	.L221
	.cfi_endproc
.LFE23:
	.size	note, .-note
	.section	.rodata.str1.8
	.align 8
.LC5:
	.string	"admission: port %d class %d queue full"
	.text
	.type	adm_queue, @function
adm_queue:
.LFB91:
	.cfi_startproc
	movl	$-1, 40(%rdx)
	movl	adm_on(%rip), %eax
	testl	%eax, %eax
	je	.L232
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbx
	movl	%esi, %ebp
	movl	128(%rdi), %eax
	testl	%eax, %eax
	je	.L227
	movl	$0, %eax
	cmpl	$0, 144(%rdi)
	js	.L227
	movl	64(%rdi), %esi
	movslq	%esi, %rax
	movslq	%ebp, %rcx
	leaq	(%rax,%rcx,8), %rcx
	leaq	qcount(%rip), %rax
	movl	(%rax,%rcx,4), %ecx
	movzbl	sw_queue(%rip), %eax
	movl	$64, %edi
	cmpl	%edi, %eax
	cmovg	%edi, %eax
	cmpl	%eax, %ecx
	jge	.L235
	movslq	%esi, %rsi
	movslq	%ebp, %rax
	leaq	(%rsi,%rax,8), %rsi
	addl	$1, %ecx
	leaq	qcount(%rip), %rax
	movl	%ecx, (%rax,%rsi,4)
	leaq	crecs(%rip), %rsi
	movslq	144(%rbx), %rcx
	leaq	(%rcx,%rcx), %rax
	leaq	(%rax,%rcx), %rdi
	movl	20(%rsi,%rdi,8), %eax
	addl	$1, %eax
	movl	%eax, 20(%rsi,%rdi,8)
	movl	144(%rbx), %eax
	movl	%eax, 40(%rdx)
	movl	$0, %eax
.L227:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L235:
	.cfi_restore_state
	movl	$11, %esi
	movl	%ebp, %edi
	call	count_drop
	movl	64(%rbx), %edx
	movl	%ebp, %esi
	leaq	.LC5(%rip), %rdi
	movl	$0, %eax
	call	note
	movl	$1, %eax
	jmp	.L227
.L232:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	ret
	.cfi_endproc
.LFE91:
	.size	adm_queue, .-adm_queue
	.section	.rodata.str1.1
.LC6:
	.string	"transmit"
.LC7:
	.string	"receive"
	.section	.rodata.str1.8
	.align 8
.LC8:
	.string	"%s timestamp FIFO of port %d full, entry lost"
	.align 8
.LC9:
	.string	"%s timestamp of port %d: %lld ns seq %d type %d"
	.text
	.type	ts_push, @function
ts_push:
.LFB97:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movl	%edi, %r10d
	movl	%esi, %edi
	movl	%r8d, %r9d
	movslq	%esi, %r8
	movslq	%r10d, %rsi
	movq	%rsi, %rax
	salq	$4, %rax
	addq	%rsi, %rax
	addq	%r8, %rax
	leaq	tsn(%rip), %rsi
	movl	(%rsi,%rax,4), %esi
	cmpl	ts_depth(%rip), %esi
	jge	.L244
	movslq	%edi, %r11
	movslq	%r10d, %r8
	movq	%r8, %rax
	salq	$4, %rax
	addq	%r8, %rax
	addq	%r11, %rax
	leal	1(%rsi), %r11d
	leaq	tsn(%rip), %r8
	movl	%r11d, (%r8,%rax,4)
	movslq	%esi, %rsi
	salq	$4, %rax
	addq	%rsi, %rax
	salq	$4, %rax
	leaq	tsq(%rip), %rsi
	addq	%rsi, %rax
	movq	%rdx, (%rax)
	movl	%ecx, 8(%rax)
	movl	%r9d, 12(%rax)
	testl	%r10d, %r10d
	leaq	.LC7(%rip), %rsi
	leaq	.LC6(%rip), %rax
	cmovne	%rax, %rsi
	movl	%ecx, %r8d
	movq	%rdx, %rcx
	movl	%edi, %edx
	leaq	.LC9(%rip), %rdi
	movl	$0, %eax
	call	note
.L236:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L244:
	.cfi_restore_state
	movslq	%r10d, %rdx
	movq	%rdx, %rax
	salq	$4, %rax
	addq	%rdx, %rax
	addq	%r8, %rax
	leaq	tsovf(%rip), %rdx
	movl	$1, (%rdx,%rax,4)
	testl	%r10d, %r10d
	leaq	.LC7(%rip), %rsi
	leaq	.LC6(%rip), %rax
	cmovne	%rax, %rsi
	movl	%edi, %edx
	leaq	.LC8(%rip), %rdi
	movl	$0, %eax
	call	note
	jmp	.L236
	.cfi_endproc
.LFE97:
	.size	ts_push, .-ts_push
	.section	.rodata.str1.1
.LC10:
	.string	"model: ERROR "
	.text
	.type	fail, @function
fail:
.LFB22:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$216, %rsp
	.cfi_def_cfa_offset 240
	movq	%rdi, %rbx
	movq	%rsi, 40(%rsp)
	movq	%rdx, 48(%rsp)
	movq	%rcx, 56(%rsp)
	movq	%r8, 64(%rsp)
	movq	%r9, 72(%rsp)
	testb	%al, %al
	je	.L247
	movaps	%xmm0, 80(%rsp)
	movaps	%xmm1, 96(%rsp)
	movaps	%xmm2, 112(%rsp)
	movaps	%xmm3, 128(%rsp)
	movaps	%xmm4, 144(%rsp)
	movaps	%xmm5, 160(%rsp)
	movaps	%xmm6, 176(%rsp)
	movaps	%xmm7, 192(%rsp)
.L247:
	addl	$1, errors(%rip)
	leaq	.LC10(%rip), %rdi
	movl	$0, %eax
	call	printf@PLT
	movl	$8, 8(%rsp)
	movl	$48, 12(%rsp)
	leaq	240(%rsp), %rax
	movq	%rax, 16(%rsp)
	leaq	32(%rsp), %rax
	movq	%rax, 24(%rsp)
	leaq	8(%rsp), %rdx
	movq	stdout@GOTPCREL(%rip), %rbp
	movq	0(%rbp), %rdi
	movq	%rbx, %rsi
	call	vfprintf@PLT
	movl	$10, %edi
	call	putchar@PLT
	movq	0(%rbp), %rdi
	call	fflush@PLT
	addq	$216, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE22:
	.size	fail, .-fail
	.section	.rodata.str1.1
.LC11:
	.string	" (optional)"
.LC12:
	.string	""
	.section	.rodata.str1.8
	.align 8
.LC14:
	.string	"residence: copy for port %d aged at least %lld ticks at dequeue, limit %lld"
	.align 8
.LC15:
	.string	"residence: copy for port %d from port %d is %lld to %lld ticks old at its dequeue, around the limit of %lld, so the test cannot know its outcome"
	.align 8
.LC16:
	.string	"port %d class %d: copy of %d bytes never fits its gate and stays queued"
	.align 8
.LC17:
	.string	"expect port %d class %d len %d from port %d%s"
	.text
	.type	expect_copy, @function
expect_copy:
.LFB104:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$88, %rsp
	.cfi_def_cfa_offset 144
	movq	%rdi, %r12
	movl	%esi, %r15d
	movl	%edx, %r13d
	movl	%ecx, %ebp
	movl	%r8d, %r14d
	movl	%r8d, 4(%rsp)
	movl	$2200, %esi
	movl	$1, %edi
	call	calloc@PLT
	movq	%rax, %rbx
	movl	%r15d, (%rax)
	movl	64(%r12), %eax
	movl	%eax, 4(%rbx)
	leaq	80(%rbx), %rdx
	movl	%ebp, %r8d
	movl	%r13d, %ecx
	movl	%r15d, %esi
	movq	%r12, %rdi
	call	edit_copy
	movl	%eax, 8(%rbx)
	movl	%r14d, 12(%rbx)
	movl	92(%r12), %eax
	movl	%eax, 20(%rbx)
	cmpl	$0, 84(%r12)
	je	.L250
	movl	88(%r12), %ebp
.L251:
	movl	%ebp, 24(%rbx)
	movl	4(%r12), %eax
	movl	%eax, 28(%rbx)
	movq	32(%r12), %rax
	movq	%rax, 56(%rbx)
	movq	40(%r12), %rax
	movslq	(%r12), %rcx
	movq	frames(%rip), %rdx
	movq	(%rdx,%rcx,8), %rdx
	movslq	2100(%rdx), %rdx
	leaq	(%rax,%rdx,8), %rdx
	movq	%rdx, 64(%rbx)
	movq	%rax, 72(%rbx)
	movl	$0, 32(%rbx)
	movl	116(%r12), %eax
	movl	%eax, 36(%rbx)
	movq	%rbx, %rdx
	movl	%r15d, %esi
	movq	%r12, %rdi
	call	adm_queue
	movl	%eax, %r14d
	testl	%eax, %eax
	jne	.L282
	cmpl	$0, 4(%rsp)
	je	.L283
	cmpl	%r15d, np(%rip)
	jg	.L261
	movq	%rbx, %rsi
	movl	%r15d, %edi
	call	push_expected
	leaq	.LC11(%rip), %r9
	jmp	.L272
.L250:
	cmpl	$1, %r13d
	movl	$-1, %eax
	cmovne	%eax, %ebp
	jmp	.L251
.L282:
	movq	%rbx, %rdi
	call	free@PLT
	jmp	.L249
.L283:
	movl	8(%rbx), %eax
	movzwl	sw_res(%rip), %esi
	movq	%rsi, 8(%rsp)
	movl	sw_tick(%rip), %edi
	movl	%edi, 16(%rsp)
	testq	%rsi, %rsi
	je	.L255
	cmpl	np(%rip), %r15d
	jge	.L256
	movq	120(%r12), %rsi
	movq	%rsi, 56(%rsp)
	movslq	(%r12), %rcx
	movq	frames(%rip), %rdx
	movq	(%rdx,%rcx,8), %rdx
	movslq	2100(%rdx), %rdx
	leaq	(%rsi,%rdx,8), %rdx
	addl	$8, %eax
	cltq
	salq	$3, %rax
	movq	%rax, 24(%rsp)
	movl	64(%r12), %esi
	movl	$1, %eax
	movl	%esi, %ecx
	sall	%cl, %eax
	movq	%rdx, %rbp
	movl	$1000000, %r13d
	leaq	72(%rsp), %rdi
	movq	%rbx, 32(%rsp)
	movq	%rdx, 40(%rsp)
	movl	%esi, 48(%rsp)
	movl	%r14d, 52(%rsp)
	movl	%eax, %ebx
	movq	%rdi, %r14
	jmp	.L259
.L258:
	movq	72(%rsp), %rbp
	subl	$1, %r13d
	je	.L284
.L259:
	movq	%r14, %rdx
	movq	%rbp, %rsi
	movl	%r15d, %edi
	call	gate_at
	testl	%ebx, %eax
	jne	.L279
	cmpq	%rbp, 72(%rsp)
	jg	.L258
	addq	$1, %rbp
	movq	%rbp, 72(%rsp)
	jmp	.L258
.L284:
	movq	32(%rsp), %rbx
	movq	40(%rsp), %rdx
	movl	48(%rsp), %esi
	movl	52(%rsp), %r14d
	movabsq	$4611686018427387904, %rbp
	jmp	.L257
.L279:
	movq	32(%rsp), %rbx
	movq	40(%rsp), %rdx
	movl	48(%rsp), %esi
	movl	52(%rsp), %r14d
.L257:
	movslq	%r15d, %rax
	leaq	res_busy(%rip), %rcx
	movq	(%rcx,%rax,8), %rax
	leaq	4999(%rdx), %rcx
	addq	$5000, %rdx
	cmpq	%rax, %rcx
	cmovge	%rdx, %rax
	movl	$400, %r8d
	movq	24(%rsp), %rcx
	movq	%rax, %rdx
	movl	%r15d, %edi
	call	earliest_fit
	movabsq	$4611686018427387904, %rdx
	cmpq	%rdx, %rbp
	je	.L261
	cmpq	%rdx, %rax
	je	.L261
	movzwl	16(%rsp), %ecx
	testq	%rcx, %rcx
	movl	$1, %edx
	cmovle	%rdx, %rcx
	leaq	1400(%rax), %r13
	movq	%rbp, %rax
	movq	56(%rsp), %rdi
	subq	%rdi, %rax
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	movsd	.LC13(%rip), %xmm1
	divsd	%xmm1, %xmm0
	cvttsd2siq	%xmm0, %rax
	cqto
	idivq	%rcx
	leaq	-1(%rax), %rsi
	movq	%r13, %rax
	subq	%rdi, %rax
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	divsd	%xmm1, %xmm0
	cvttsd2siq	%xmm0, %rax
	cqto
	idivq	%rcx
	leaq	2(%rax), %r8
	cmpq	%rsi, 8(%rsp)
	jl	.L285
	cmpq	%r8, 8(%rsp)
	jl	.L286
.L263:
	movslq	%r15d, %rax
	movq	24(%rsp), %rcx
	leaq	200(%rcx,%r13), %rcx
	leaq	res_busy(%rip), %rdx
	movq	%rcx, (%rdx,%rax,8)
.L255:
	cmpl	np(%rip), %r15d
	jge	.L256
.L261:
	movslq	%r15d, %rax
	imulq	$10832, %rax, %rax
	leaq	eng(%rip), %rdx
	movl	10824(%rdx,%rax), %eax
	testl	%eax, %eax
	jle	.L264
	movl	8(%rbx), %edx
	leal	8(%rdx), %ecx
	movslq	%ecx, %rcx
	salq	$3, %rcx
	movq	%rcx, 8(%rsp)
	movq	64(%rbx), %rbp
	subl	$1, %eax
	cltq
	movslq	%r15d, %rcx
	imulq	$1354, %rcx, %rcx
	leaq	1288(%rax,%rcx), %rcx
	leaq	eng(%rip), %rax
	movq	8(%rax,%rcx,8), %rax
	movq	8208(%rax), %rax
	leaq	16200(%rbp,%rax,2), %rsi
	movl	4(%rbx), %edi
	cmpq	%rsi, %rbp
	jg	.L265
	movl	$1, %r13d
	movl	%edi, %ecx
	sall	%cl, %r13d
	movl	%edx, 32(%rsp)
	movq	%rbx, 16(%rsp)
	movq	%rsi, %rbx
	movq	%r12, 24(%rsp)
	movl	%edi, %r12d
	jmp	.L270
.L285:
	movq	8(%rsp), %rcx
	movq	%rsi, %rdx
	movl	%r15d, %esi
	leaq	.LC14(%rip), %rdi
	movl	$0, %eax
	call	note
	leaq	res_busy(%rip), %rax
	movslq	%r15d, %rdx
	movq	(%rax,%rdx,8), %rcx
	cmpq	%rcx, %rbp
	cmovl	%rcx, %rbp
	addq	$200, %rbp
	movq	%rbp, (%rax,%rdx,8)
	movq	%rbx, %rdi
	call	adm_copy_gone
	movl	$12, %esi
	movl	%r15d, %edi
	call	count_drop
	movq	%rbx, %rdi
	call	free@PLT
	jmp	.L249
.L286:
	movl	4(%r12), %edx
	movq	8(%rsp), %r9
	movq	%rsi, %rcx
	movl	%r15d, %esi
	leaq	.LC15(%rip), %rdi
	movl	$0, %eax
	call	fail
	jmp	.L263
.L266:
	cmpq	%rbp, 72(%rsp)
	jg	.L269
	addq	$1, %rbp
	movq	%rbp, 72(%rsp)
.L269:
	movq	72(%rsp), %rbp
.L268:
	addl	$1, %r14d
	cmpl	$999999, %r14d
	jg	.L280
	cmpq	%rbp, %rbx
	jl	.L287
.L270:
	leaq	72(%rsp), %rdx
	movq	%rbp, %rsi
	movl	%r15d, %edi
	call	gate_at
	testl	%eax, %r13d
	je	.L266
	movq	8(%rsp), %rax
	leaq	425(%rbp,%rax), %rcx
	movq	%rbp, %rdx
	movl	%r12d, %esi
	movl	%r15d, %edi
	call	first_closed
	movq	%rax, %rbp
	movabsq	$4611686018427387904, %rax
	cmpq	%rax, %rbp
	jne	.L268
	movq	16(%rsp), %rbx
	movq	24(%rsp), %r12
	jmp	.L264
.L287:
	movl	32(%rsp), %edx
	movl	%r12d, %edi
	movq	16(%rsp), %rbx
	movq	24(%rsp), %r12
	jmp	.L265
.L280:
	movl	32(%rsp), %edx
	movl	%r12d, %edi
	movq	16(%rsp), %rbx
	movq	24(%rsp), %r12
.L265:
	movl	$1, 12(%rbx)
	movl	$1, 44(%rbx)
	movl	%edx, %ecx
	movl	%edi, %edx
	movl	%r15d, %esi
	leaq	.LC16(%rip), %rdi
	movl	$0, %eax
	call	note
.L264:
	movq	%rbx, %rsi
	movl	%r15d, %edi
	call	push_expected
	cmpl	$0, 4(%rsp)
	leaq	.LC12(%rip), %r9
	leaq	.LC11(%rip), %rax
	cmovne	%rax, %r9
.L272:
	movl	8(%rbx), %ecx
	movl	4(%rbx), %edx
	movl	4(%r12), %r8d
	movl	%r15d, %esi
	leaq	.LC17(%rip), %rdi
	movl	$0, %eax
	call	note
.L249:
	addq	$88, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L256:
	.cfi_restore_state
	movq	%rbx, %rsi
	movl	%r15d, %edi
	call	push_expected
	leaq	.LC12(%rip), %r9
	jmp	.L272
	.cfi_endproc
.LFE104:
	.size	expect_copy, .-expect_copy
	.type	expect_cpu, @function
expect_cpu:
.LFB105:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movq	%rdi, %rbp
	movl	%esi, %r12d
	movl	%edx, %r13d
	movl	$2200, %esi
	movl	$1, %edi
	call	calloc@PLT
	movq	%rax, %rbx
	movslq	0(%rbp), %rdx
	movq	frames(%rip), %rax
	movq	(%rax,%rdx,8), %r14
	movl	np(%rip), %esi
	movl	%esi, (%rbx)
	movl	64(%rbp), %eax
	movl	%eax, 4(%rbx)
	testl	%r12d, %r12d
	je	.L289
	leaq	80(%rbx), %rdi
	movl	2100(%r14), %eax
	leal	-4(%rax), %edx
	movslq	%edx, %rdx
	movq	%r14, %rsi
	call	memcpy@PLT
	movl	2100(%r14), %eax
	subl	$4, %eax
.L290:
	movl	%eax, 8(%rbx)
	movl	%r12d, 32(%rbx)
	movl	%r13d, 12(%rbx)
	movl	$-1, 20(%rbx)
	movl	$-1, 24(%rbx)
	movl	4(%rbp), %eax
	movl	%eax, 28(%rbx)
	movq	32(%rbp), %rax
	movq	%rax, 56(%rbx)
	movq	40(%rbp), %rax
	movq	%rax, 72(%rbx)
	movq	%rbx, %rdx
	movl	np(%rip), %esi
	movq	%rbp, %rdi
	call	adm_queue
	testl	%eax, %eax
	jne	.L294
	movq	%rbx, %rsi
	movl	np(%rip), %edi
	call	push_expected
.L288:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
.L289:
	.cfi_restore_state
	leaq	80(%rbx), %rdx
	movl	$0, %r8d
	movl	$0, %ecx
	movq	%rbp, %rdi
	call	edit_copy
	subl	$4, %eax
	jmp	.L290
.L294:
	movq	%rbx, %rdi
	call	free@PLT
	jmp	.L288
	.cfi_endproc
.LFE105:
	.size	expect_cpu, .-expect_cpu
	.section	.rodata.str1.8
	.align 8
.LC18:
	.string	"expect port %d a stomped cut-through copy of %d bytes from port %d%s"
	.text
	.type	ct_push_stomp, @function
ct_push_stomp:
.LFB140:
	.cfi_startproc
	movl	172(%rdi), %eax
	btl	%esi, %eax
	jc	.L303
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$8, %rsp
	.cfi_def_cfa_offset 64
	movq	%rdi, %rbp
	movl	%esi, %r12d
	movl	%edx, %r13d
	movl	%ecx, %r14d
	movl	%r8d, %r15d
	btsl	%esi, %eax
	movl	%eax, 172(%rdi)
	testl	%edx, %edx
	je	.L306
.L297:
	movl	$2200, %esi
	movl	$1, %edi
	call	calloc@PLT
	movq	%rax, %rbx
	movl	%r12d, (%rax)
	movl	64(%rbp), %eax
	movl	%eax, 4(%rbx)
	leaq	80(%rbx), %rdx
	movl	%r15d, %r8d
	movl	%r14d, %ecx
	movl	%r12d, %esi
	movq	%rbp, %rdi
	call	edit_copy
	movl	%eax, 8(%rbx)
	testl	%r13d, %r13d
	sete	%al
	movzbl	%al, %eax
	movl	%eax, 12(%rbx)
	movl	$1, 48(%rbx)
	movl	$-1, 20(%rbx)
	movl	$-1, 24(%rbx)
	movl	$-1, 40(%rbx)
	movl	4(%rbp), %eax
	movl	%eax, 28(%rbx)
	movq	24(%rbp), %rax
	movq	%rax, 56(%rbx)
	movq	40(%rbp), %rax
	movq	%rax, 64(%rbx)
	movq	%rax, 72(%rbx)
	movq	%rbx, %rsi
	movl	%r12d, %edi
	call	push_expected
	testl	%r13d, %r13d
	movl	4(%rbp), %ecx
	movl	8(%rbx), %edx
	leaq	.LC11(%rip), %r8
	leaq	.LC12(%rip), %rax
	cmovne	%rax, %r8
	movl	%r12d, %esi
	leaq	.LC18(%rip), %rdi
	movl	$0, %eax
	call	note
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L306:
	.cfi_restore_state
	movl	$56, %ebx
.L298:
	movl	%ebx, %esi
	movl	%r12d, %edi
	call	vb_stats_unknown@PLT
	addl	$1, %ebx
	cmpl	$60, %ebx
	jne	.L298
	jmp	.L297
.L303:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	.cfi_restore 14
	.cfi_restore 15
	ret
	.cfi_endproc
.LFE140:
	.size	ct_push_stomp, .-ct_push_stomp
	.type	reg_kind, @function
reg_kind:
.LFB167:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	subq	$16, %rsp
	.cfi_def_cfa_offset 48
	movl	%edi, %ebx
	cmpl	$32767, %edi
	ja	.L358
	cmpl	$4095, %edi
	jbe	.L310
	movl	np(%rip), %eax
	addl	$9, %eax
	sall	$9, %eax
	cmpl	%eax, %edi
	jb	.L359
.L311:
	movl	np(%rip), %eax
	addl	$17, %eax
	sall	$6, %eax
	cmpl	%eax, %ebx
	jnb	.L322
	andl	$63, %ebx
	movl	$1, %eax
	cmpl	$20, %ebx
	jbe	.L307
	cmpl	$24, %ebx
	je	.L338
	cmpl	$44, %ebx
	setbe	%al
	movzbl	%al, %eax
	addl	%eax, %eax
	jmp	.L307
.L358:
	call	vb_stats_kind@PLT
.L307:
	addq	$16, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 32
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L359:
	.cfi_restore_state
	leal	-4096(%rdi), %r12d
	shrl	$9, %r12d
	movl	%edi, %ebp
	andl	$511, %ebp
	leal	-256(%rbp), %eax
	cmpl	$255, %eax
	ja	.L360
.L332:
	testb	$1, %bh
	je	.L320
	andl	$4, %ebx
	cmpl	$1, %ebx
	sbbl	%eax, %eax
	andl	$2, %eax
	addl	$2, %eax
	jmp	.L307
.L360:
	leaq	4(%rsp), %rcx
	leaq	8(%rsp), %rdx
	movl	%ebp, %esi
	movl	%r12d, %edi
	call	vb_cbs_reg@PLT
	testl	%eax, %eax
	jne	.L332
	cmpl	$60, %ebp
	ja	.L361
	movl	$1, %edx
	movl	%ebp, %ecx
	salq	%cl, %rdx
	movabsq	$1229782937962086400, %rcx
	testq	%rcx, %rdx
	jne	.L315
	testl	$285217041, %edx
	je	.L307
	jmp	.L332
.L361:
	leal	-224(%rbp), %edx
	cmpl	$12, %edx
	ja	.L307
	movl	$4369, %ecx
	btq	%rdx, %rcx
	jnc	.L307
.L315:
	cmpl	np(%rip), %r12d
	jge	.L307
	jmp	.L332
.L320:
	leaq	4(%rsp), %rcx
	leaq	8(%rsp), %rdx
	movl	%ebp, %esi
	movl	%r12d, %edi
	call	vb_cbs_reg@PLT
	movl	%eax, %edx
	movl	$1, %eax
	testl	%edx, %edx
	jne	.L307
	cmpl	$4, %ebp
	je	.L335
	cmpl	$28, %ebp
	je	.L335
	andl	$495, %ebx
	movl	$4, %eax
	cmpl	$32, %ebx
	je	.L307
	leal	-224(%rbp), %eax
	cmpl	$12, %eax
	seta	%dl
	cmpl	$32, %ebp
	seta	%al
	movzbl	%al, %eax
	andl	%edx, %eax
	addl	$1, %eax
	jmp	.L307
.L335:
	movl	$2, %eax
	jmp	.L307
.L310:
	cmpl	$1023, %edi
	ja	.L311
	cmpl	$196, %edi
	ja	.L323
	cmpl	$163, %edi
	ja	.L324
	cmpl	$160, %edi
	ja	.L322
	cmpl	$99, %edi
	jbe	.L362
	leal	-100(%rdi), %ecx
	movl	$1, %eax
	salq	%cl, %rax
	movabsq	$76861433622560768, %rdx
	testq	%rdx, %rax
	jne	.L346
	cmpl	$100, %edi
	je	.L347
	cmpl	$160, %edi
	jne	.L322
	movl	$3, %eax
	jmp	.L307
.L362:
	cmpl	$24, %edi
	jbe	.L363
	leal	-64(%rdi), %ecx
	cmpl	$32, %ecx
	ja	.L322
	movl	$1, %eax
	salq	%cl, %rax
	testl	$69905, %eax
	jne	.L349
	cmpl	$32, %ecx
	jne	.L322
	movl	$2, %eax
	jmp	.L307
.L324:
	leal	-164(%rdi), %ecx
	movl	$1, %eax
	salq	%cl, %rax
	testl	$4353, %eax
	jne	.L343
	movabsq	$4563402752, %rdx
	testq	%rdx, %rax
	jne	.L344
	cmpl	$168, %edi
	jne	.L322
	movl	$4, %eax
	jmp	.L307
.L363:
	movl	$1, %eax
	movl	%edi, %ecx
	salq	%cl, %rax
	movq	%rax, %rdx
	movl	$2, %eax
	testl	$1118481, %edx
	jne	.L307
	cmpl	$24, %edi
	jne	.L322
	movl	$1, %eax
	jmp	.L307
.L323:
	cmpl	$260, %edi
	jbe	.L364
	leal	-512(%rdi), %ecx
	cmpl	$20, %ecx
	ja	.L322
	movl	$1, %eax
	salq	%cl, %rax
	movq	%rax, %rdx
	movl	$1, %eax
	testl	$69905, %edx
	jne	.L307
	cmpl	$20, %ecx
	jne	.L322
	movl	$3, %eax
	jmp	.L307
.L364:
	cmpl	$199, %edi
	jbe	.L322
	leal	-200(%rbx), %ecx
	movl	$1, %eax
	salq	%cl, %rax
	movabsq	$72057594039046161, %rdx
	testq	%rdx, %rax
	jne	.L341
	movabsq	$1152921504606847232, %rdx
	testq	%rdx, %rax
	jne	.L365
.L322:
	subl	$272, %ebx
	cmpl	$20, %ebx
	setbe	%al
	movzbl	%al, %eax
	jmp	.L307
.L338:
	movl	$3, %eax
	jmp	.L307
.L341:
	movl	$1, %eax
	jmp	.L307
.L365:
	movl	$2, %eax
	jmp	.L307
.L343:
	movl	$2, %eax
	jmp	.L307
.L344:
	movl	$1, %eax
	jmp	.L307
.L346:
	movl	$1, %eax
	jmp	.L307
.L347:
	movl	$2, %eax
	jmp	.L307
.L349:
	movl	$1, %eax
	jmp	.L307
	.cfi_endproc
.LFE167:
	.size	reg_kind, .-reg_kind
	.type	ct_judge, @function
ct_judge:
.LFB143:
	.cfi_startproc
	movl	160(%rdi), %eax
	orl	164(%rdi), %eax
	je	.L394
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movq	%rdi, %r12
	movl	%esi, %r14d
	movslq	(%rdi), %rdx
	movq	frames(%rip), %rax
	movq	(%rax,%rdx,8), %r15
	movl	92(%rdi), %eax
	movl	$0, 8(%rsp)
	testl	%eax, %eax
	js	.L368
	cltq
	salq	$4, %rax
	leaq	psfp(%rip), %rdx
	movl	(%rdx,%rax), %eax
	movl	%eax, %edx
	andl	$2047, %edx
	testl	$65536, %eax
	je	.L386
	testl	%edx, %edx
	je	.L386
	movl	2100(%r15), %eax
	subl	$4, %eax
	cmpl	%edx, %eax
	setg	%al
	movzbl	%al, %eax
	movl	%eax, 8(%rsp)
.L368:
	movq	%r12, %rdi
	call	rx_error
	movl	8(%rsp), %edi
	orl	%eax, %edi
	movl	%edi, 4(%rsp)
	setne	15(%rsp)
	leaq	24(%rsp), %rdx
	leaq	28(%rsp), %rsi
	movq	%r12, %rdi
	call	ct_rtag
	cmpl	$0, np(%rip)
	jle	.L369
	movl	$0, %ebx
	jmp	.L380
.L386:
	movl	$0, 8(%rsp)
	jmp	.L368
.L398:
	movl	$56, %r13d
.L373:
	movl	%r13d, %esi
	movl	%ebx, %edi
	call	vb_stats_unknown@PLT
	addl	$1, %r13d
	cmpl	$60, %r13d
	jne	.L373
	jmp	.L374
.L375:
	movl	$1, %edx
	movl	$57, %esi
	movl	%ebx, %edi
	call	vb_stats_add@PLT
	movzbl	%r13b, %r13d
	orl	8(%rsp), %r13d
	je	.L374
	movl	$1, %edx
	movl	$58, %esi
	movl	%ebx, %edi
	call	vb_stats_add@PLT
	jmp	.L374
.L400:
	movl	64(%r12), %esi
	movl	%ebx, %edi
	call	ct_queue_sdu
	movl	%eax, %edx
	movl	2100(%r15), %eax
	subl	$4, %eax
	cmpl	%edx, %eax
	jle	.L397
.L377:
	cmpl	$0, 4(%rsp)
	jne	.L378
	testl	%r14d, %r14d
	je	.L378
	movl	$1, %eax
	movl	%ebx, %ecx
	sall	%cl, %eax
	movl	%eax, %edx
	notl	%edx
	andl	%edx, 100(%r12)
	orl	%eax, 168(%r12)
	testl	%ebp, %ebp
	jne	.L378
	movl	$1, %r8d
	movl	24(%rsp), %ecx
	movl	28(%rsp), %edx
	movl	%ebx, %esi
	movq	%r12, %rdi
	call	expect_copy
	jmp	.L378
.L397:
	testl	%r14d, %r14d
	setne	%al
	testl	%ebp, %ebp
	je	.L379
	testb	%al, %al
	je	.L379
.L376:
	movl	$1, %eax
	movl	%ebx, %ecx
	sall	%cl, %eax
	orl	%eax, 176(%r12)
	jmp	.L371
.L379:
	testl	%ebp, %ebp
	jne	.L371
	testb	%al, %al
	je	.L371
	movl	$1, %eax
	movl	%ebx, %ecx
	sall	%cl, %eax
	orl	%eax, 180(%r12)
	jmp	.L371
.L369:
	testl	%r14d, %r14d
	je	.L366
	movl	$0, 160(%r12)
	movl	$0, 164(%r12)
.L366:
	addq	$40, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L399:
	.cfi_restore_state
	movl	2100(%r15), %r13d
	movl	64(%r12), %esi
	movl	%ebx, %edi
	call	ct_queue_sdu
	testb	$2, 8(%r12)
	jne	.L398
	leal	-4(%r13), %edx
	cmpl	%eax, %edx
	setg	%r13b
	cmpb	$0, 15(%rsp)
	jne	.L375
	testb	%r13b, %r13b
	jne	.L375
	movl	$1, %edx
	movl	$56, %esi
	movl	%ebx, %edi
	call	vb_stats_add@PLT
	movl	64(%r12), %esi
	movl	%ebx, %edi
	call	ct_queue_sdu
	movl	%eax, %edx
	movl	2100(%r15), %eax
	subl	$4, %eax
	cmpl	%edx, %eax
	jg	.L377
	jmp	.L376
.L370:
	testl	%r14d, %r14d
	jne	.L399
.L374:
	cmpl	$0, 4(%rsp)
	je	.L400
.L378:
	movl	24(%rsp), %r8d
	movl	28(%rsp), %ecx
	movl	%ebp, %edx
	movl	%ebx, %esi
	movq	%r12, %rdi
	call	ct_push_stomp
.L371:
	addl	$1, %ebx
	cmpl	%ebx, np(%rip)
	jle	.L369
.L380:
	movl	160(%r12), %ebp
	movl	%ebx, %ecx
	shrl	%cl, %ebp
	andl	$1, %ebp
	jne	.L370
	movl	164(%r12), %eax
	btl	%ebx, %eax
	jnc	.L371
	testl	%r14d, %r14d
	je	.L374
	movl	$56, %r13d
	jmp	.L373
.L394:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	.cfi_restore 14
	.cfi_restore 15
	ret
	.cfi_endproc
.LFE143:
	.size	ct_judge, .-ct_judge
	.type	class_grants, @function
class_grants:
.LFB84:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	sw_cells(%rip), %ebx
	movslq	%edi, %rdi
	movl	%ebx, %edx
	andl	$2047, %edx
	movl	$1, %eax
	leaq	cells_cls(%rip), %rcx
	cmpl	%edx, (%rcx,%rdi,4)
	jl	.L401
	call	shared_pool
	shrl	$16, %ebx
	andl	$2047, %ebx
	cmpl	%ebx, %eax
	setl	%al
	movzbl	%al, %eax
.L401:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE84:
	.size	class_grants, .-class_grants
	.section	.rodata.str1.1
.LC19:
	.string	"aged out %012llx vid %d"
	.section	.rodata.str1.8
	.align 8
.LC20:
	.string	"FDB entry %012llx vid %d looked up %lld cycles after its refresh, inside the aging band of one to two sweeps (%lld cycles): the test cannot know the outcome"
	.text
	.type	fdb_age_check, @function
fdb_age_check:
.LFB65:
	.cfi_startproc
	movl	sw_tick(%rip), %eax
	movl	%eax, %r8d
	shrl	$16, %r8d
	movl	%r8d, %r8d
	testq	%r8, %r8
	je	.L411
	movl	%edi, %edx
	movl	%esi, %ecx
	movzwl	%ax, %eax
	testq	%rax, %rax
	movl	$1, %esi
	cmovle	%rsi, %rax
	imulq	%rax, %r8
	subq	$1, %rax
	cmpq	$32, %r8
	movl	$0, %esi
	cmovge	%rsi, %rax
	movslq	%ecx, %rdi
	movslq	%edx, %rsi
	leaq	(%rdi,%rdi,4), %rdi
	leaq	(%rsi,%rsi,4), %rsi
	salq	$5, %rsi
	leaq	(%rsi,%rdi,8), %rsi
	leaq	fdb(%rip), %rdi
	cmpl	$0, (%rdi,%rsi)
	je	.L411
	movslq	%ecx, %rdi
	movslq	%edx, %rsi
	leaq	(%rdi,%rdi,4), %rdi
	leaq	(%rsi,%rsi,4), %rsi
	salq	$5, %rsi
	leaq	(%rsi,%rdi,8), %rsi
	leaq	fdb(%rip), %rdi
	cmpl	$0, 4(%rdi,%rsi)
	jne	.L411
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movl	$32, %esi
	cmpq	%rsi, %r8
	cmovl	%rsi, %r8
	movslq	%ecx, %rdi
	movslq	%edx, %rsi
	leaq	(%rdi,%rdi,4), %rdi
	leaq	(%rsi,%rsi,4), %rsi
	salq	$5, %rsi
	leaq	(%rsi,%rdi,8), %rdi
	leaq	fdb(%rip), %r9
	movq	now_cyc(%rip), %rsi
	subq	32(%r9,%rdi), %rsi
	addq	%r8, %rax
	salq	$10, %rax
	leaq	64(%rax,%rax), %rax
	cmpq	%rsi, %rax
	jl	.L414
	salq	$10, %r8
	leaq	-63(%r8), %rax
	cmpq	%rsi, %rax
	jle	.L415
.L405:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
.L414:
	.cfi_restore_state
	movq	%r9, %rbp
	movslq	%ecx, %r14
	movslq	%edx, %r13
	leaq	0(,%r14,4), %r12
	leaq	0(,%r13,4), %rbx
	movl	24(%r9,%rdi), %edx
	movq	16(%r9,%rdi), %rsi
	leaq	.LC19(%rip), %rdi
	movl	$0, %eax
	call	note
	addq	%r14, %r12
	addq	%r13, %rbx
	salq	$5, %rbx
	leaq	(%rbx,%r12,8), %rax
	movl	$0, 0(%rbp,%rax)
	jmp	.L405
.L415:
	leaq	fdb(%rip), %r10
	movslq	%ecx, %rcx
	movslq	%edx, %rdx
	leaq	0(,%rcx,4), %rdi
	leaq	(%rdi,%rcx), %r11
	leaq	0(,%rdx,4), %rax
	leaq	(%rax,%rdx), %r9
	salq	$5, %r9
	leaq	(%r9,%r11,8), %r9
	movl	24(%r10,%r9), %r9d
	addq	%rdx, %rax
	salq	$5, %rax
	leaq	(%rax,%r11,8), %rax
	movq	16(%r10,%rax), %rax
	movq	%rsi, %rcx
	movl	%r9d, %edx
	movq	%rax, %rsi
	leaq	.LC20(%rip), %rdi
	movl	$0, %eax
	call	fail
	jmp	.L405
.L411:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	.cfi_restore 14
	ret
	.cfi_endproc
.LFE65:
	.size	fdb_age_check, .-fdb_age_check
	.type	fdb_insert, @function
fdb_insert:
.LFB67:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rdi, %rbp
	movl	%esi, %r12d
	movl	%edx, %r14d
	movl	%ecx, %r13d
	leaq	8(%rsp), %rbx
	movq	%rbx, %rdx
	call	hash_key
	movl	$8, %esi
	movq	%rbx, %rdi
	call	zcrc
	andl	$1023, %eax
	movl	%eax, %ebx
	movl	$0, %r15d
.L417:
	movl	%r15d, %esi
	movl	%ebx, %edi
	call	fdb_age_check
	addl	$1, %r15d
	cmpl	$4, %r15d
	jne	.L417
	movslq	%ebx, %rax
	leaq	(%rax,%rax,4), %rdx
	salq	$5, %rdx
	leaq	fdb(%rip), %rax
	addq	%rax, %rdx
	movq	%rdx, %rax
	movl	$0, %ecx
	jmp	.L420
.L418:
	addl	$1, %ecx
	addq	$40, %rax
	cmpl	$4, %ecx
	je	.L427
.L420:
	cmpl	$0, (%rax)
	je	.L418
	cmpq	%rbp, 16(%rax)
	jne	.L418
	cmpl	%r12d, 24(%rax)
	jne	.L418
	leaq	fdb(%rip), %rsi
	movslq	%ecx, %rcx
	movslq	%ebx, %rbx
	leaq	0(,%rcx,4), %rdx
	leaq	(%rdx,%rcx), %r8
	leaq	0(,%rbx,4), %rax
	leaq	(%rax,%rbx), %rdi
	salq	$5, %rdi
	leaq	(%rdi,%r8,8), %rdi
	movl	%r14d, 28(%rsi,%rdi)
	leaq	(%rax,%rbx), %rdi
	salq	$5, %rdi
	leaq	(%rdi,%r8,8), %rdi
	movl	%r13d, 4(%rsi,%rdi)
	leaq	(%rax,%rbx), %rdi
	salq	$5, %rdi
	leaq	(%rdi,%r8,8), %rdi
	movl	$1, 8(%rsi,%rdi)
	movq	now_cyc(%rip), %rdx
	movq	%rdx, 32(%rsi,%rdi)
	movl	$0, %ecx
	jmp	.L416
.L427:
	movl	$0, %eax
.L422:
	movl	(%rdx), %ecx
	testl	%ecx, %ecx
	je	.L428
	addl	$1, %eax
	addq	$40, %rdx
	cmpl	$4, %eax
	jne	.L422
	movl	$1, %ecx
.L416:
	movl	%ecx, %eax
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L428:
	.cfi_restore_state
	leaq	fdb(%rip), %rdi
	cltq
	movslq	%ebx, %rbx
	leaq	0(,%rax,4), %rsi
	leaq	(%rsi,%rax), %r9
	leaq	0(,%rbx,4), %rdx
	leaq	(%rdx,%rbx), %r8
	salq	$5, %r8
	leaq	(%r8,%r9,8), %r8
	movl	$1, (%rdi,%r8)
	leaq	(%rdx,%rbx), %r8
	salq	$5, %r8
	leaq	(%r8,%r9,8), %r8
	movq	%rbp, 16(%rdi,%r8)
	leaq	(%rdx,%rbx), %r8
	salq	$5, %r8
	leaq	(%r8,%r9,8), %r8
	movl	%r12d, 24(%rdi,%r8)
	leaq	(%rdx,%rbx), %r8
	salq	$5, %r8
	leaq	(%r8,%r9,8), %r8
	movl	%r14d, 28(%rdi,%r8)
	leaq	(%rdx,%rbx), %r8
	salq	$5, %r8
	leaq	(%r8,%r9,8), %r8
	movl	%r13d, 4(%rdi,%r8)
	leaq	(%rdx,%rbx), %r8
	salq	$5, %r8
	leaq	(%r8,%r9,8), %r8
	movl	$1, 8(%rdi,%r8)
	movq	now_cyc(%rip), %rdx
	movq	%rdx, 32(%rdi,%r8)
	jmp	.L416
	.cfi_endproc
.LFE67:
	.size	fdb_insert, .-fdb_insert
	.type	fdb_find, @function
fdb_find:
.LFB66:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rdi, %r12
	movl	%esi, %r15d
	leaq	8(%rsp), %rbx
	movq	%rbx, %rdx
	call	hash_key
	movl	$8, %esi
	movq	%rbx, %rdi
	call	zcrc
	movl	%eax, %r13d
	andl	$1023, %r13d
	andl	$1023, %eax
	leaq	(%rax,%rax,4), %r14
	salq	$5, %r14
	leaq	fdb(%rip), %rbx
	addq	%r14, %rbx
	movl	$0, %ebp
	jmp	.L432
.L430:
	addl	$1, %ebp
	addq	$40, %rbx
	cmpl	$4, %ebp
	je	.L435
.L432:
	movl	%ebp, %esi
	movl	%r13d, %edi
	call	fdb_age_check
	cmpl	$0, (%rbx)
	je	.L430
	cmpq	%r12, 16(%rbx)
	jne	.L430
	cmpl	%r15d, 24(%rbx)
	jne	.L430
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,4), %rax
	leaq	(%r14,%rax,8), %rax
	leaq	fdb(%rip), %rdx
	addq	%rdx, %rax
	jmp	.L429
.L435:
	movl	$0, %eax
.L429:
	addq	$24, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE66:
	.size	fdb_find, .-fdb_find
	.globl	m_frame_build
	.type	m_frame_build, @function
m_frame_build:
.LFB31:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rdi, %r13
	movq	%rsi, %r12
	movl	%edx, %r15d
	movl	%ecx, %r14d
	movl	%r8d, 8(%rsp)
	movl	%r9d, 12(%rsp)
	movl	80(%rsp), %ebp
	call	frame_alloc
	movl	%eax, 4(%rsp)
	movslq	%eax, %rdx
	movq	frames(%rip), %rax
	movq	(%rax,%rdx,8), %rbx
	movq	%rbx, %rax
	movl	$40, %ecx
.L437:
	movq	%r13, %rdx
	sarq	%cl, %rdx
	movb	%dl, (%rax)
	subl	$8, %ecx
	addq	$1, %rax
	cmpl	$-8, %ecx
	jne	.L437
	leaq	6(%rbx), %rax
	movl	$40, %ecx
.L438:
	movq	%r12, %rdx
	sarq	%cl, %rdx
	movb	%dl, (%rax)
	subl	$8, %ecx
	addq	$1, %rax
	cmpl	$-8, %ecx
	jne	.L438
	movl	$12, %edi
	testl	%r15d, %r15d
	js	.L439
	movb	$-127, 12(%rbx)
	movb	$0, 13(%rbx)
	movl	%r15d, %eax
	movzbl	%ah, %eax
	movb	%al, 14(%rbx)
	movb	%r15b, 15(%rbx)
	movl	$16, %edi
.L439:
	testl	%r14d, %r14d
	js	.L440
	movslq	%edi, %rax
	movb	$-15, (%rbx,%rax)
	leal	1(%rdi), %eax
	cltq
	movb	$-63, (%rbx,%rax)
	leal	2(%rdi), %eax
	cltq
	movb	$0, (%rbx,%rax)
	leal	3(%rdi), %eax
	cltq
	movb	$0, (%rbx,%rax)
	leal	5(%rdi), %eax
	leal	4(%rdi), %edx
	movslq	%edx, %rdx
	movl	%r14d, %ecx
	movzbl	%ch, %ecx
	movb	%cl, (%rbx,%rdx)
	addl	$6, %edi
	cltq
	movb	%r14b, (%rbx,%rax)
.L440:
	movslq	%edi, %rax
	movl	8(%rsp), %ecx
	movzbl	%ch, %edx
	movb	%dl, (%rbx,%rax)
	leal	1(%rdi), %eax
	cltq
	movb	%cl, (%rbx,%rax)
	movl	$2096, %r12d
	movl	12(%rsp), %eax
	cmpl	%r12d, %eax
	cmovle	%eax, %r12d
	imull	$-1640531535, %ebp, %eax
	addl	$12345, %eax
	movl	$1, %edx
	cmove	%edx, %eax
	leal	-4(%r12), %esi
	leal	2(%rdi), %edx
	cmpl	%esi, %edx
	jge	.L441
	leal	3(%rdi), %edx
	movslq	%edx, %rdx
	movl	$24, %ecx
	movl	$-2, %r9d
	subl	%edi, %r9d
.L442:
	movl	%ebp, %edi
	sarl	%cl, %edi
	movb	%dil, -1(%rbx,%rdx)
	leal	(%r9,%rdx), %edi
	cmpl	$3, %edi
	setle	%r8b
	cmpl	%edx, %esi
	setg	%dil
	movq	%rdx, %r10
	addq	$1, %rdx
	subl	$8, %ecx
	testb	%dil, %r8b
	jne	.L442
	cmpl	%r10d, %esi
	jle	.L441
	movslq	%r10d, %rdx
	leaq	(%rbx,%rdx), %rcx
	leal	-5(%r12), %edi
	subl	%r10d, %edi
	leaq	1(%rbx,%rdx), %rdx
	addq	%rdx, %rdi
.L443:
	movl	%eax, %edx
	sall	$13, %edx
	xorl	%edx, %eax
	movl	%eax, %edx
	shrl	$17, %edx
	xorl	%eax, %edx
	movl	%edx, %eax
	sall	$5, %eax
	xorl	%edx, %eax
	movb	%al, (%rcx)
	addq	$1, %rcx
	cmpq	%rcx, %rdi
	jne	.L443
.L441:
	movq	%rbx, %rdi
	call	put_fcs
	movl	%r12d, 2100(%rbx)
	movl	4(%rsp), %eax
	addq	$24, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE31:
	.size	m_frame_build, .-m_frame_build
	.globl	m_frame_copy
	.type	m_frame_copy, @function
m_frame_copy:
.LFB32:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	call	frame_alloc
	movq	frames(%rip), %rdx
	movslq	%eax, %rcx
	movq	(%rdx,%rcx,8), %rcx
	movslq	%ebx, %rbx
	movq	(%rdx,%rbx,8), %rsi
	movq	(%rsi), %rdx
	movq	%rdx, (%rcx)
	movq	2096(%rsi), %rdx
	movq	%rdx, 2096(%rcx)
	leaq	8(%rcx), %rdi
	andq	$-8, %rdi
	subq	%rdi, %rcx
	subq	%rcx, %rsi
	addl	$2104, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	rep movsq
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE32:
	.size	m_frame_copy, .-m_frame_copy
	.globl	m_frame_set_byte
	.type	m_frame_set_byte, @function
m_frame_set_byte:
.LFB33:
	.cfi_startproc
	cmpl	$2099, %esi
	jg	.L452
	movslq	%edi, %rdi
	movq	frames(%rip), %rax
	movq	(%rax,%rdi,8), %rax
	movslq	%esi, %rsi
	movb	%dl, (%rax,%rsi)
.L452:
	ret
	.cfi_endproc
.LFE33:
	.size	m_frame_set_byte, .-m_frame_set_byte
	.globl	m_frame_set_len
	.type	m_frame_set_len, @function
m_frame_set_len:
.LFB34:
	.cfi_startproc
	movslq	%edi, %rdi
	movq	frames(%rip), %rax
	movq	(%rax,%rdi,8), %rax
	movl	%esi, 2100(%rax)
	ret
	.cfi_endproc
.LFE34:
	.size	m_frame_set_len, .-m_frame_set_len
	.globl	m_frame_refcs
	.type	m_frame_refcs, @function
m_frame_refcs:
.LFB35:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movslq	%edi, %rdi
	movq	frames(%rip), %rax
	movq	(%rax,%rdi,8), %rdi
	movl	2100(%rdi), %eax
	leal	-4(%rax), %esi
	call	put_fcs
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE35:
	.size	m_frame_refcs, .-m_frame_refcs
	.globl	m_frame_bad_fcs
	.type	m_frame_bad_fcs, @function
m_frame_bad_fcs:
.LFB36:
	.cfi_startproc
	movslq	%edi, %rdi
	movq	frames(%rip), %rax
	movq	(%rax,%rdi,8), %rdx
	movl	2100(%rdx), %eax
	subl	$1, %eax
	cltq
	xorb	$90, (%rdx,%rax)
	ret
	.cfi_endproc
.LFE36:
	.size	m_frame_bad_fcs, .-m_frame_bad_fcs
	.globl	m_frame_len
	.type	m_frame_len, @function
m_frame_len:
.LFB37:
	.cfi_startproc
	movslq	%edi, %rdi
	movq	frames(%rip), %rax
	movq	(%rax,%rdi,8), %rax
	movl	2100(%rax), %eax
	ret
	.cfi_endproc
.LFE37:
	.size	m_frame_len, .-m_frame_len
	.globl	m_frame_byte
	.type	m_frame_byte, @function
m_frame_byte:
.LFB38:
	.cfi_startproc
	movslq	%edi, %rdi
	movq	frames(%rip), %rax
	movq	(%rax,%rdi,8), %rax
	movslq	%esi, %rsi
	movzbl	(%rax,%rsi), %eax
	ret
	.cfi_endproc
.LFE38:
	.size	m_frame_byte, .-m_frame_byte
	.globl	m_frame_word
	.type	m_frame_word, @function
m_frame_word:
.LFB39:
	.cfi_startproc
	movslq	%edi, %rdi
	movq	frames(%rip), %rax
	movq	(%rax,%rdi,8), %r8
	movl	2100(%r8), %r9d
	movl	$0, %eax
	movl	$0, %edi
	movslq	%esi, %rdx
	addq	%rdx, %r8
	jmp	.L462
.L461:
	addq	$1, %rax
	cmpq	$4, %rax
	je	.L464
.L462:
	leal	(%rsi,%rax), %edx
	cmpl	%edx, %r9d
	jle	.L461
	movzbl	(%r8,%rax), %edx
	leal	0(,%rax,8), %ecx
	sall	%cl, %edx
	orl	%edx, %edi
	jmp	.L461
.L464:
	movl	%edi, %eax
	ret
	.cfi_endproc
.LFE39:
	.size	m_frame_word, .-m_frame_word
	.section	.rodata.str1.1
.LC21:
	.string	"rb"
.LC22:
	.string	"cannot open pcap %s"
	.section	.rodata.str1.8
	.align 8
.LC23:
	.string	"pcap %s has no little-endian microsecond header"
	.section	.rodata.str1.1
.LC24:
	.string	"pcap record too long"
.LC25:
	.string	"pcap %s truncated"
	.text
	.globl	m_pcap_load
	.type	m_pcap_load, @function
m_pcap_load:
.LFB40:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$72, %rsp
	.cfi_def_cfa_offset 128
	movq	%rdi, 8(%rsp)
	movq	%rsi, %r15
	leaq	.LC21(%rip), %rsi
	call	fopen@PLT
	movl	$0, (%r15)
	testq	%rax, %rax
	je	.L478
	movq	%rax, %r14
	leaq	32(%rsp), %rdi
	movq	%rax, %rcx
	movl	$24, %edx
	movl	$1, %esi
	call	fread@PLT
	cmpq	$24, %rax
	jne	.L468
	cmpb	$-44, 32(%rsp)
	jne	.L468
	cmpb	$-61, 33(%rsp)
	jne	.L468
	movl	$-1, %r13d
	leaq	16(%rsp), %rax
	movq	%rax, (%rsp)
.L469:
	movq	%r14, %rcx
	movl	$16, %edx
	movl	$1, %esi
	movq	(%rsp), %rdi
	call	fread@PLT
	cmpq	$16, %rax
	jne	.L472
	movzbl	25(%rsp), %ebx
	sall	$8, %ebx
	movzbl	26(%rsp), %eax
	sall	$16, %eax
	orl	%eax, %ebx
	movzbl	24(%rsp), %eax
	orl	%eax, %ebx
	movzbl	27(%rsp), %eax
	sall	$24, %eax
	orl	%eax, %ebx
	call	frame_alloc
	testl	%r13d, %r13d
	cmovs	%eax, %r13d
	cmpl	$2100, %ebx
	ja	.L479
	movl	%ebx, %r12d
	movslq	%eax, %rbp
	movq	frames(%rip), %rax
	movq	(%rax,%rbp,8), %rdi
	movq	%r14, %rcx
	movq	%r12, %rdx
	movl	$1, %esi
	call	fread@PLT
	cmpq	%rax, %r12
	jne	.L480
	movq	frames(%rip), %rax
	movq	(%rax,%rbp,8), %rax
	movl	%ebx, 2100(%rax)
	addl	$1, (%r15)
	jmp	.L469
.L478:
	movq	8(%rsp), %rsi
	leaq	.LC22(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$-1, %r13d
	jmp	.L465
.L468:
	movq	8(%rsp), %rsi
	leaq	.LC23(%rip), %rdi
	movl	$0, %eax
	call	fail
	movq	%r14, %rdi
	call	fclose@PLT
	movl	$-1, %r13d
	jmp	.L465
.L479:
	leaq	.LC24(%rip), %rdi
	movl	$0, %eax
	call	fail
.L472:
	movq	%r14, %rdi
	call	fclose@PLT
.L465:
	movl	%r13d, %eax
	addq	$72, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L480:
	.cfi_restore_state
	movq	8(%rsp), %rsi
	leaq	.LC25(%rip), %rdi
	movl	$0, %eax
	call	fail
	jmp	.L472
	.cfi_endproc
.LFE40:
	.size	m_pcap_load, .-m_pcap_load
	.section	.rodata.str1.1
.LC26:
	.string	"wb"
	.text
	.globl	m_pcap_open
	.type	m_pcap_open, @function
m_pcap_open:
.LFB41:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	subq	$32, %rsp
	.cfi_def_cfa_offset 48
	movl	%edi, %ebx
	movabsq	$1125911209624532, %rax
	movl	$0, %edx
	movq	%rax, (%rsp)
	movq	%rdx, 8(%rsp)
	movabsq	$4295032831, %rax
	movq	%rax, 16(%rsp)
	movl	$1, %eax
	cmpl	$17, %edi
	jbe	.L486
.L481:
	addq	$32, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 16
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
.L486:
	.cfi_restore_state
	movq	%rsi, %rdi
	leaq	.LC26(%rip), %rsi
	call	fopen@PLT
	movq	%rax, %rcx
	movslq	%ebx, %rbx
	leaq	pcap_out(%rip), %rax
	movq	%rcx, (%rax,%rbx,8)
	testq	%rcx, %rcx
	je	.L484
	movq	%rsp, %rdi
	movl	$24, %edx
	movl	$1, %esi
	call	fwrite@PLT
	movl	$0, %eax
	jmp	.L481
.L484:
	movl	$1, %eax
	jmp	.L481
	.cfi_endproc
.LFE41:
	.size	m_pcap_open, .-m_pcap_open
	.globl	m_pcap_close
	.type	m_pcap_close, @function
m_pcap_close:
.LFB43:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	leaq	pcap_out(%rip), %rbx
	leaq	144(%rbx), %rbp
	jmp	.L489
.L488:
	addq	$8, %rbx
	cmpq	%rbp, %rbx
	je	.L492
.L489:
	movq	(%rbx), %rdi
	testq	%rdi, %rdi
	je	.L488
	call	fclose@PLT
	movq	$0, (%rbx)
	jmp	.L488
.L492:
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE43:
	.size	m_pcap_close, .-m_pcap_close
	.section	.rodata.str1.1
.LC27:
	.string	"w"
	.text
	.globl	m_tags_open
	.type	m_tags_open, @function
m_tags_open:
.LFB44:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	movq	%rsi, %rdi
	leaq	.LC27(%rip), %rsi
	call	fopen@PLT
	movslq	%ebx, %rbx
	leaq	tags_out(%rip), %rdx
	movq	%rax, (%rdx,%rbx,8)
	testq	%rax, %rax
	sete	%al
	movzbl	%al, %eax
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE44:
	.size	m_tags_open, .-m_tags_open
	.globl	m_tags_close
	.type	m_tags_close, @function
m_tags_close:
.LFB46:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	leaq	tags_out(%rip), %rbx
	leaq	144(%rbx), %rbp
	jmp	.L497
.L496:
	addq	$8, %rbx
	cmpq	%rbp, %rbx
	je	.L500
.L497:
	movq	(%rbx), %rdi
	testq	%rdi, %rdi
	je	.L496
	call	fclose@PLT
	movq	$0, (%rbx)
	jmp	.L496
.L500:
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE46:
	.size	m_tags_close, .-m_tags_close
	.globl	m_reset_core
	.type	m_reset_core, @function
m_reset_core:
.LFB51:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rdi, 8(%rsp)
	call	vb_reset@PLT
	leaq	port(%rip), %r10
	leaq	5168(%r10), %r11
	movl	$0, %eax
	jmp	.L503
.L524:
	movl	%edi, 8(%r9)
	movl	$255, 16(%r9)
	movl	$99485166, 24(%r9)
	movl	$99485166, 28(%r9)
	movl	$99485166, 32(%r9)
	movl	$99485166, 36(%r9)
	movl	$1024, 20(%r9)
	addq	$304, %r10
	cmpq	%r11, %r10
	je	.L523
.L503:
	movq	%r10, %r9
	movl	$38, %ecx
	movq	%r10, %rdi
	rep stosq
	movl	$1, 4(%r10)
	movl	ncls(%rip), %r8d
	movl	$0, %esi
	movl	$0, %edi
.L502:
	leal	7(%rsi), %edx
	testl	%esi, %esi
	cmovns	%esi, %edx
	sarl	$3, %edx
	sall	%cl, %edx
	orl	%edx, %edi
	addl	%r8d, %esi
	addl	$3, %ecx
	cmpl	$24, %ecx
	jne	.L502
	jmp	.L524
.L523:
	movl	$80, sw_tick(%rip)
	movl	$0, sw_res(%rip)
	sall	$5, %r8d
	movl	$1024, %eax
	subl	%r8d, %eax
	sall	$16, %eax
	orl	$32, %eax
	movl	%eax, sw_cells(%rip)
	movl	$64, sw_queue(%rip)
	movl	ct_delay_reset(%rip), %eax
	sall	$8, %eax
	orl	$65536, %eax
	movl	%eax, sw_fwd(%rip)
	movl	$0, scratch(%rip)
	movl	$-2147483648, tb_frac(%rip)
	movl	$12, tb_ns(%rip)
	movl	$0, tb_load_ns(%rip)
	movl	$0, tb_load_hi(%rip)
	movl	$0, tb_load_lo(%rip)
	movl	$0, tb_step_hi(%rip)
	movl	$0, tb_step_lo(%rip)
	movl	$0, irq_drop_en(%rip)
	movl	$0, irq_ts_en(%rip)
	movl	$0, irq_swap_en(%rip)
	movl	$0, irq_en(%rip)
	movl	$0, tbl_cmd(%rip)
	pxor	%xmm0, %xmm0
	movaps	%xmm0, tbl_data(%rip)
	movq	$0, 16+tbl_data(%rip)
	movaps	%xmm0, tbl_answer(%rip)
	movq	$0, 16+tbl_answer(%rip)
	movl	$0, tbl_answer_known(%rip)
	movl	$0, tbl_err(%rip)
	movl	$0, gcl_write(%rip)
	movl	$0, gcl_interval(%rip)
	movl	$0, gcl_gates(%rip)
	movl	$0, gcl_index(%rip)
	movl	$0, gcl_sel(%rip)
	movl	$-1, last_cnt_port(%rip)
	movl	$0, learn_drops(%rip)
	leaq	eng(%rip), %r12
	leaq	184144(%r12), %r13
	jmp	.L504
.L505:
	movq	10312(%rbp,%rbx,8), %rdi
	call	free@PLT
	addq	$1, %rbx
	cmpl	%ebx, 10824(%rbp)
	jg	.L505
.L507:
	movl	$10832, %edx
	movl	$0, %esi
	movq	%rbp, %rdi
	call	memset@PLT
	addq	$10832, %r12
	cmpq	%r13, %r12
	je	.L506
.L504:
	movq	%r12, %rbp
	movl	$0, %ebx
	cmpl	$0, 10824(%r12)
	jg	.L505
	jmp	.L507
.L506:
	movl	$0, nsteps(%rip)
	movl	$163840, %edx
	movl	$0, %esi
	leaq	fdb(%rip), %rdi
	call	memset@PLT
	movl	$16384, %edx
	movl	$0, %esi
	leaq	vlan_member(%rip), %rdi
	call	memset@PLT
	movl	$16384, %edx
	movl	$0, %esi
	leaq	vlan_untag(%rip), %rdi
	call	memset@PLT
	movl	$32768, %edx
	movl	$0, %esi
	leaq	stab(%rip), %rdi
	call	memset@PLT
	leaq	stash(%rip), %rdx
	movl	$0, %eax
	movl	$32, %ecx
	movq	%rdx, %rdi
	rep stosq
	leaq	rules(%rip), %rdx
	movl	$48, %ecx
	movq	%rdx, %rdi
	rep stosq
	leaq	psfp(%rip), %rdx
	movl	$512, %ecx
	movq	%rdx, %rdi
	rep stosq
	leaq	frer(%rip), %rbx
	leaq	2048(%rbx), %rbp
.L508:
	movq	(%rbx), %rdi
	call	free@PLT
	movq	$0, (%rbx)
	addq	$8, %rbx
	cmpq	%rbx, %rbp
	jne	.L508
	leaq	recs(%rip), %rdx
	movl	$640, %ecx
	movl	$0, %eax
	movq	%rdx, %rdi
	rep stosq
	movl	$0, ninfl(%rip)
	leaq	nexp(%rip), %r13
	leaq	expq(%rip), %rbp
	leaq	136(%rbp), %r15
	jmp	.L509
.L510:
	movq	0(%rbp), %rax
	movq	(%rax,%rbx), %rdi
	call	free@PLT
	addq	$8, %rbx
	cmpq	%rbx, %r12
	jne	.L510
.L513:
	movl	$0, (%r14)
	addq	$4, %r13
	addq	$8, %rbp
	cmpq	%r15, %rbp
	je	.L511
.L509:
	movq	%r13, %r14
	movl	0(%r13), %eax
	movslq	%eax, %r12
	salq	$3, %r12
	movl	$0, %ebx
	testl	%eax, %eax
	jg	.L510
	jmp	.L513
.L511:
	movl	$98304, %edx
	movl	$0, %esi
	leaq	crecs(%rip), %rdi
	call	memset@PLT
	pxor	%xmm0, %xmm0
	movaps	%xmm0, cells_port(%rip)
	movaps	%xmm0, 16+cells_port(%rip)
	movaps	%xmm0, 32+cells_port(%rip)
	movaps	%xmm0, 48+cells_port(%rip)
	movl	$0, 64+cells_port(%rip)
	movaps	%xmm0, cells_cls(%rip)
	movaps	%xmm0, 16+cells_cls(%rip)
	leaq	qcount(%rip), %rdx
	movl	$0, %eax
	movl	$68, %ecx
	movq	%rdx, %rdi
	rep stosq
	leaq	res_busy(%rip), %rdx
	movl	$17, %ecx
	movq	%rdx, %rdi
	rep stosq
	movl	$1024, cells_free(%rip)
	leaq	tsn(%rip), %rdx
	movl	$17, %ecx
	movq	%rdx, %rdi
	rep stosq
	leaq	tsovf(%rip), %rdx
	movl	$17, %ecx
	movq	%rdx, %rdi
	rep stosq
	movl	$0, n_inj_copies(%rip)
	movl	$-1, inj_pending(%rip)
	movq	8(%rsp), %rax
	movq	%rax, now_cyc(%rip)
	addq	$24, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE51:
	.size	m_reset_core, .-m_reset_core
	.globl	m_init
	.type	m_init, @function
m_init:
.LFB52:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movl	%edx, %eax
	movl	%ecx, %edx
	movl	%edi, np(%rip)
	movl	16(%rsp), %ecx
	movl	%ecx, ct_delay_reset(%rip)
	movl	%esi, ncls(%rip)
	movl	%eax, nhist(%rip)
	movl	%edx, nstreams(%rip)
	movl	%r8d, gcl_depth(%rip)
	movl	%r9d, merge_mask(%rip)
	movl	24(%rsp), %eax
	movl	%eax, verbose(%rip)
	movl	%edx, %eax
	shrl	$31, %eax
	addl	%edx, %eax
	sarl	%eax
	movl	%eax, sbuckets(%rip)
	leaq	note(%rip), %r8
	leaq	fail(%rip), %rcx
	call	vb_init@PLT
	movl	$0, %edi
	call	m_reset_core@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE52:
	.size	m_init, .-m_init
	.globl	m_errors
	.type	m_errors, @function
m_errors:
.LFB53:
	.cfi_startproc
	movl	errors(%rip), %eax
	ret
	.cfi_endproc
.LFE53:
	.size	m_errors, .-m_errors
	.globl	m_gate_now
	.type	m_gate_now, @function
m_gate_now:
.LFB60:
	.cfi_startproc
	subq	$16, %rsp
	.cfi_def_cfa_offset 24
	leaq	8(%rsp), %rdx
	call	gate_at
	addq	$16, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE60:
	.size	m_gate_now, .-m_gate_now
	.globl	m_admission
	.type	m_admission, @function
m_admission:
.LFB77:
	.cfi_startproc
	movl	%edi, adm_on(%rip)
	ret
	.cfi_endproc
.LFE77:
	.size	m_admission, .-m_admission
	.globl	m_cells_used
	.type	m_cells_used, @function
m_cells_used:
.LFB78:
	.cfi_startproc
	movslq	%edi, %rdi
	leaq	cells_port(%rip), %rax
	movl	(%rax,%rdi,4), %eax
	ret
	.cfi_endproc
.LFE78:
	.size	m_cells_used, .-m_cells_used
	.globl	m_free_cells
	.type	m_free_cells, @function
m_free_cells:
.LFB79:
	.cfi_startproc
	movl	cells_free(%rip), %eax
	ret
	.cfi_endproc
.LFE79:
	.size	m_free_cells, .-m_free_cells
	.globl	m_ts_depth
	.type	m_ts_depth, @function
m_ts_depth:
.LFB95:
	.cfi_startproc
	movl	$16, %eax
	cmpl	%eax, %edi
	cmovg	%eax, %edi
	movl	%edi, ts_depth(%rip)
	ret
	.cfi_endproc
.LFE95:
	.size	m_ts_depth, .-m_ts_depth
	.globl	m_ts_pop
	.type	m_ts_pop, @function
m_ts_pop:
.LFB99:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rcx, %r11
	movq	16(%rsp), %r10
	movslq	%edi, %rbx
	movslq	%esi, %rcx
	movq	%rcx, %rax
	salq	$4, %rax
	addq	%rcx, %rax
	addq	%rbx, %rax
	leaq	tsn(%rip), %rcx
	cmpl	$0, (%rcx,%rax,4)
	setg	%cl
	setg	%bl
	movzbl	%bl, %ebx
	movl	%ebx, (%rdx)
	leaq	tsovf(%rip), %rbx
	cmpl	$0, (%rbx,%rax,4)
	setne	%al
	movzbl	%al, %eax
	andl	%ecx, %eax
	movl	%eax, (%r11)
	movl	$0, (%r9)
	movl	$0, (%r8)
	movq	$0, (%r10)
	cmpl	$0, (%rdx)
	jne	.L537
.L534:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L537:
	.cfi_restore_state
	movslq	%edi, %rdi
	movslq	%esi, %rsi
	movq	%rsi, %rbx
	salq	$4, %rbx
	addq	%rsi, %rbx
	addq	%rdi, %rbx
	leaq	tsovf(%rip), %rax
	movl	$0, (%rax,%rbx,4)
	leaq	tsq(%rip), %rdx
	movq	%rbx, %rax
	salq	$8, %rax
	leaq	(%rdx,%rax), %rdi
	movl	8(%rdi), %ecx
	movl	%ecx, (%r8)
	movl	12(%rdi), %ecx
	movl	%ecx, (%r9)
	movq	(%rdi), %rcx
	movq	%rcx, (%r10)
	leaq	16(%rdx,%rax), %rsi
	movl	$240, %edx
	call	memmove@PLT
	leaq	tsn(%rip), %rax
	subl	$1, (%rax,%rbx,4)
	jmp	.L534
	.cfi_endproc
.LFE99:
	.size	m_ts_pop, .-m_ts_pop
	.globl	m_ts_count
	.type	m_ts_count, @function
m_ts_count:
.LFB100:
	.cfi_startproc
	movslq	%edi, %rdi
	movslq	%esi, %rsi
	movq	%rsi, %rax
	salq	$4, %rax
	addq	%rsi, %rax
	addq	%rdi, %rax
	leaq	tsn(%rip), %rdx
	movl	(%rdx,%rax,4), %eax
	ret
	.cfi_endproc
.LFE100:
	.size	m_ts_count, .-m_ts_count
	.section	.rodata.str1.8
	.align 8
.LC28:
	.string	"port %d: stream gate %d changes while the header of a frame at %lld ns is classified, so the test cannot know the outcome"
	.section	.rodata.str1.1
.LC29:
	.string	"model ran out of FRER records"
	.section	.rodata.str1.8
	.align 8
.LC30:
	.string	"admission: frames from port %d and port %d are received at the same time, so the order of their cell grants is not known"
	.align 8
.LC31:
	.string	"admission: port %d reaches its cell limit with the first cell of a frame, where the rules for the class charge at the decision leave the outcome open"
	.align 8
.LC32:
	.string	"admission: port %d class %d first cell, port holds %d, class %d, pool %d"
	.align 8
.LC33:
	.string	"port %d parked copy of stream %d seq %d waits for the copy from port %d"
	.align 8
.LC34:
	.string	"port %d frame %d ends bad (counter %d)"
	.align 8
.LC35:
	.string	"admission: port %d frame refused cell %d of %d"
	.align 8
.LC36:
	.string	"admission: model ran out of cell records"
	.align 8
.LC37:
	.string	"port %d frame %d truncated by the port cell limit, cut-through copies to %x (sure) %x (may)"
	.align 8
.LC38:
	.string	"stream %d seq %d: a copy that only may cut through decides the commit of a truncated frame, so the test cannot know it"
	.align 8
.LC39:
	.string	"port %d frame %d needs more cells than its port limit while the port holds other cells: the test cannot know whether it is refused at its first cell or truncated"
	.text
	.globl	m_advance
	.type	m_advance, @function
m_advance:
.LFB119:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$120, %rsp
	.cfi_def_cfa_offset 176
	movq	%rdi, 8(%rsp)
	movq	%rsi, now_ptp(%rip)
	leaq	infl(%rip), %r13
	jmp	.L540
.L542:
	addl	$1, %ebp
	addq	$192, %r12
	cmpl	%ebx, %ebp
	je	.L738
.L543:
	movq	%r12, %rdi
	call	next_event
	cmpq	%r15, %rax
	jge	.L542
	movl	48(%r12), %esi
	movl	%esi, (%rsp)
	movq	%rax, %r15
	movl	%ebp, %r14d
	jmp	.L542
.L738:
	testl	%r14d, %r14d
	js	.L541
	movq	8(%rsp), %rax
	cmpq	%rax, %r15
	jg	.L541
	movq	%r15, now_cyc(%rip)
	cmpl	$0, (%rsp)
	jne	.L544
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	leaq	(%rcx,%r13), %rbx
	movq	%rbx, 32(%rsp)
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movslq	0(%r13,%rcx), %rsi
	movq	frames(%rip), %rcx
	movq	(%rcx,%rsi,8), %rsi
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	4(%r13,%rcx), %r15d
	movl	2100(%rsi), %ecx
	leaq	(%rax,%rdx), %rdi
	salq	$6, %rdi
	movl	$1, 48(%r13,%rdi)
	leaq	(%rax,%rdx), %rdi
	salq	$6, %rdi
	movl	$-1, 92(%r13,%rdi)
	leaq	(%rax,%rdx), %rdi
	salq	$6, %rdi
	movl	$0, 96(%r13,%rdi)
	leaq	(%rax,%rdx), %rdi
	salq	$6, %rdi
	movl	$-1, 112(%r13,%rdi)
	movl	$-1, 108(%r13,%rdi)
	cmpl	$17, %ecx
	jle	.L739
	leaq	6(%rsi), %rdi
	movq	%rsi, %rax
	movl	$0, %ebp
.L547:
	salq	$8, %rbp
	movzbl	(%rax), %edx
	orq	%rdx, %rbp
	addq	$1, %rax
	cmpq	%rdi, %rax
	jne	.L547
	leaq	6(%rsi), %rax
	leaq	12(%rsi), %r8
	movl	$0, %r12d
.L548:
	salq	$8, %r12
	movzbl	(%rax), %edx
	orq	%rdx, %r12
	addq	$1, %rax
	cmpq	%r8, %rax
	jne	.L548
	cmpb	$-127, 12(%rsi)
	je	.L740
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	$0, 80(%r13,%rax)
	movl	(%rsp), %r10d
.L550:
	movslq	%r15d, %rax
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,2), %rax
	salq	$4, %rax
	leaq	port(%rip), %rdx
	movl	4(%rdx,%rax), %edx
	movslq	%r14d, %rdi
	leaq	(%rdi,%rdi), %rax
	leaq	(%rax,%rdi), %r8
	salq	$6, %r8
	movl	%edx, %r9d
	shrl	$12, %r9d
	andl	$7, %r9d
	movl	%r9d, 68(%r13,%r8)
	leaq	(%rax,%rdi), %r8
	salq	$6, %r8
	movl	$0, 72(%r13,%r8)
	andl	$4095, %edx
	movl	%edx, 76(%r13,%r8)
	movl	$12, %eax
.L551:
	leal	9(%rax), %edx
	cmpl	%edx, %ecx
	jle	.L692
	movslq	%eax, %rcx
	movl	(%rsp), %r9d
	movl	%eax, %edx
	cmpb	$-15, (%rsi,%rcx)
	jne	.L552
	movzbl	1(%rsi,%rcx), %edx
	cmpb	$-63, %dl
	jne	.L741
	leal	6(%rax), %edx
	movl	$1, %r9d
	jmp	.L552
.L739:
	movl	$1, 52(%r13,%rdi)
.L546:
	movl	sw_fwd(%rip), %esi
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	4(%r13,%rcx), %edi
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	$0, 160(%r13,%rcx)
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	$0, 164(%r13,%rcx)
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	$0, 168(%r13,%rcx)
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	$0, 172(%r13,%rcx)
	cmpl	$0, 52(%r13,%rcx)
	jne	.L540
	cmpl	$0, 60(%r13,%rcx)
	jne	.L540
	movl	np(%rip), %edx
	cmpl	%edx, %edi
	jge	.L540
	movl	8(%r13,%rcx), %eax
	andl	$8, %eax
	movl	%eax, %r15d
	jne	.L540
	movq	%rcx, %rax
	leaq	infl(%rip), %rcx
	cmpl	$2, 96(%rcx,%rax)
	je	.L540
	movzbl	%sil, %esi
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	64(%rcx,%rax), %eax
	btl	%eax, %esi
	jnc	.L540
	testl	%edx, %edx
	jle	.L611
	leaq	10824+eng(%rip), %rdi
	leaq	16+port(%rip), %r12
	movl	$0, %ebx
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movq	%rcx, %rbp
	addq	%rax, %rbp
	movl	%r14d, 4(%rsp)
	movq	%rdi, %r14
	movl	%r15d, 16(%rsp)
	jmp	.L620
.L740:
	movzbl	13(%rsi), %edx
	testb	%dl, %dl
	sete	%r10b
	movzbl	%r10b, %r10d
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	%r10d, 80(%r13,%rax)
	testb	%dl, %dl
	jne	.L550
	movslq	%r14d, %rdi
	leaq	(%rdi,%rdi), %rdx
	movq	%rax, %r8
	movzbl	14(%rsi), %eax
	shrb	$5, %al
	movzbl	%al, %eax
	movl	%eax, 68(%r13,%r8)
	leaq	(%rdx,%rdi), %r8
	salq	$6, %r8
	movzbl	14(%rsi), %eax
	shrb	$4, %al
	andl	$1, %eax
	movl	%eax, 72(%r13,%r8)
	movzbl	14(%rsi), %eax
	sall	$8, %eax
	andl	$3840, %eax
	movzbl	15(%rsi), %r8d
	orl	%r8d, %eax
	addq	%rdi, %rdx
	salq	$6, %rdx
	movl	%eax, 76(%r13,%rdx)
	testl	%eax, %eax
	jne	.L691
	movq	%rdx, %rax
	movslq	%r15d, %rdx
	leaq	(%rdx,%rdx,8), %rdi
	leaq	(%rdx,%rdi,2), %rdx
	salq	$4, %rdx
	leaq	port(%rip), %rdi
	movl	4(%rdi,%rdx), %edx
	andl	$4095, %edx
	leaq	infl(%rip), %rdi
	movl	%edx, 76(%rdi,%rax)
	movl	$1, %r10d
	movl	$16, %eax
	jmp	.L551
.L691:
	movl	$1, %r10d
	movl	$16, %eax
	jmp	.L551
.L741:
	sete	%r9b
	movzbl	%r9b, %r9d
	movl	%eax, %edx
	jmp	.L552
.L692:
	movl	(%rsp), %r9d
	movl	%eax, %edx
.L552:
	movslq	%r14d, %rcx
	leaq	(%rcx,%rcx,2), %rcx
	salq	$6, %rcx
	movl	%r9d, 84(%r13,%rcx)
	movslq	%edx, %rdx
	movzbl	(%rsi,%rdx), %ebx
	movb	%bl, 4(%rsp)
	movzbl	1(%rsi,%rdx), %ebx
	cltq
	movzbl	(%rsi,%rax), %r8d
	movzbl	1(%rsi,%rax), %r11d
	testl	%r9d, %r9d
	je	.L554
	movq	%rcx, %rdx
	movzbl	4(%rsi,%rax), %ecx
	sall	$8, %ecx
	movzbl	5(%rsi,%rax), %eax
	orl	%ecx, %eax
	movl	%eax, 88(%r13,%rdx)
.L554:
	movslq	%r14d, %rax
	leaq	(%rax,%rax), %rdi
	leaq	(%rdi,%rax), %rdx
	salq	$6, %rdx
	movl	68(%r13,%rdx), %ecx
	movl	%ecx, 24(%rsp)
	movq	%rdx, %rdi
	movslq	%r15d, %rax
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,2), %rax
	salq	$4, %rax
	leal	(%rcx,%rcx,2), %ecx
	leaq	port(%rip), %rdx
	movl	8(%rdx,%rax), %eax
	shrl	%cl, %eax
	andl	$7, %eax
	cltd
	idivl	ncls(%rip)
	movl	%edx, 64(%r13,%rdi)
	cmpl	np(%rip), %r15d
	jge	.L555
	movzbl	%r8b, %r8d
	sall	$8, %r8d
	movzbl	%r11b, %r11d
	orl	%r11d, %r8d
	cmpl	$35063, %r8d
	je	.L556
	movzbl	4(%rsp), %eax
	sall	$8, %eax
	movl	%eax, %edx
	movzbl	%bl, %eax
	orl	%edx, %eax
	cmpl	$35063, %eax
	jne	.L557
	testl	%r9d, %r9d
	jne	.L556
.L557:
	movq	%rbp, %rdx
	shrq	$4, %rdx
	movabsq	$103282638848, %rax
	cmpq	%rax, %rdx
	je	.L742
.L555:
	testl	%r10d, %r10d
	je	.L558
	movzbl	14(%rsi), %eax
	sall	$8, %eax
	andl	$3840, %eax
	movzbl	15(%rsi), %edx
	orl	%edx, %eax
	cmpl	$4095, %eax
	je	.L559
.L558:
	movslq	%r15d, %rax
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,2), %rax
	salq	$4, %rax
	leaq	port(%rip), %rdx
	testb	$4, (%rdx,%rax)
	je	.L560
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movslq	76(%r13,%rax), %rdx
	leaq	vlan_member(%rip), %rax
	movl	(%rax,%rdx,4), %eax
	btl	%r15d, %eax
	jnc	.L559
.L560:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	76(%r13,%rax), %esi
	movl	%esi, 4(%rsp)
	leaq	104(%rsp), %rax
	movq	%rax, %rbx
	movq	%rax, %rdx
	movq	%rbp, %rdi
	call	hash_key
	movl	$8, %esi
	movq	%rbx, 40(%rsp)
	movq	%rbx, %rdi
	call	zcrc
	movl	sbuckets(%rip), %ebx
	movl	$0, %edx
	divl	%ebx
	movl	%edx, 48(%rsp)
	movl	$8, %esi
	movq	40(%rsp), %rdi
	call	crc_hqx
	movzwl	%ax, %eax
	movl	$0, %edx
	divl	%ebx
	movslq	48(%rsp), %rax
	salq	$7, %rax
	leaq	stab(%rip), %rsi
	addq	%rsi, %rax
	movslq	%edx, %rcx
	salq	$7, %rcx
	addq	%rsi, %rcx
	movl	(%rsp), %esi
	jmp	.L564
.L556:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	$2, 60(%rdx,%rax)
	jmp	.L546
.L742:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	$1, 60(%rdx,%rax)
	jmp	.L546
.L559:
	leaq	infl(%rip), %rsi
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	$1, 52(%rsi,%rcx)
	movl	$2, 56(%rsi,%rcx)
	jmp	.L546
.L744:
	movl	4(%rsp), %ebx
	cmpl	16(%rax), %ebx
	jne	.L561
	movslq	%esi, %rsi
	movslq	48(%rsp), %rax
	leaq	(%rsi,%rax,4), %rax
	salq	$5, %rax
	leaq	stab(%rip), %rdx
	addq	%rax, %rdx
	movl	24(%rdx), %eax
	movl	28(%rdx), %edi
	movl	20(%rdx), %edx
	jmp	.L562
.L563:
	addl	$1, %esi
	addq	$32, %rax
	addq	$32, %rcx
	cmpl	$4, %esi
	je	.L743
.L564:
	cmpl	$0, (%rax)
	je	.L561
	cmpq	8(%rax), %rbp
	je	.L744
.L561:
	cmpl	$0, 16384(%rcx)
	je	.L563
	cmpq	16392(%rcx), %rbp
	jne	.L563
	movl	4(%rsp), %ebx
	cmpl	16400(%rcx), %ebx
	jne	.L563
	movslq	%esi, %rsi
	movslq	%edx, %rdx
	leaq	(%rsi,%rdx,4), %rax
	salq	$5, %rax
	leaq	stab(%rip), %rdx
	addq	%rax, %rdx
	movl	16408(%rdx), %eax
	movl	16412(%rdx), %edi
	movl	16404(%rdx), %edx
	jmp	.L562
.L743:
	leaq	stash(%rip), %rax
	movl	(%rsp), %edx
	jmp	.L566
.L565:
	addl	$1, %edx
	addq	$32, %rax
	cmpl	$8, %edx
	je	.L745
.L566:
	cmpl	$0, (%rax)
	je	.L565
	cmpq	8(%rax), %rbp
	jne	.L565
	movl	4(%rsp), %ebx
	cmpl	16(%rax), %ebx
	jne	.L565
	movslq	%edx, %rax
	salq	$5, %rax
	leaq	stash(%rip), %rdx
	addq	%rax, %rdx
	movl	24(%rdx), %eax
	movl	28(%rdx), %edi
	movl	20(%rdx), %edx
	jmp	.L562
.L745:
	leaq	rules(%rip), %rax
	leaq	384(%rax), %r11
	movabsq	$281474708275200, %rbx
	jmp	.L569
.L567:
	addq	$24, %rax
	cmpq	%r11, %rax
	je	.L746
.L569:
	movl	16(%rax), %edi
	testl	$65536, %edi
	je	.L567
	movl	4(%rax), %esi
	movl	8(%rax), %r10d
	movl	12(%rax), %r8d
	movq	%rsi, %rdx
	salq	$32, %rdx
	movabsq	$281470681743360, %rcx
	andq	%rcx, %rdx
	movl	(%rax), %ecx
	orq	%rcx, %rdx
	xorq	%rbp, %rdx
	movq	%r8, %rcx
	salq	$28, %rcx
	andq	%rbx, %rcx
	movl	%r10d, %r9d
	shrl	$4, %r9d
	movl	%r9d, %r9d
	orq	%r9, %rcx
	testq	%rcx, %rdx
	jne	.L567
	movl	%esi, %edx
	shrl	$16, %edx
	andl	$4095, %edx
	movl	4(%rsp), %ecx
	xorl	%ecx, %edx
	shrl	$20, %r8d
	andl	%edx, %r8d
	movl	%esi, %edx
	shrl	$28, %edx
	andl	$7, %edx
	movl	24(%rsp), %ecx
	xorl	%ecx, %edx
	movl	%edi, %ecx
	andl	$7, %ecx
	andl	%ecx, %edx
	orl	%r8d, %edx
	jne	.L567
	shrl	$31, %esi
	addl	%r10d, %r10d
	orl	%r10d, %esi
	andl	$31, %esi
	cmpl	%r15d, %esi
	je	.L568
	testb	$8, %dil
	jne	.L567
.L568:
	movl	%edi, %edx
	shrl	$4, %edx
	movzbl	%dl, %edx
	movl	%edi, %eax
	shrl	$12, %eax
	andl	$7, %eax
	shrl	$15, %edi
	andl	$1, %edi
.L562:
	movslq	%r14d, %rcx
	leaq	(%rcx,%rcx,2), %rcx
	salq	$6, %rcx
	movl	%edx, 92(%r13,%rcx)
	testl	%edx, %edx
	js	.L571
	testl	%edi, %edi
	je	.L571
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx,2), %rcx
	salq	$6, %rcx
	cltd
	idivl	ncls(%rip)
	leaq	infl(%rip), %rax
	movl	%edx, 64(%rax,%rcx)
.L571:
	testb	$1, 2+sw_fwd(%rip)
	je	.L572
	btq	$40, %r12
	jnc	.L747
.L572:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	76(%r13,%rax), %esi
	movq	%rbp, %rdi
	call	fdb_find
	testq	%rax, %rax
	je	.L574
	movl	28(%rax), %r8d
.L575:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movslq	76(%r13,%rax), %rdx
	leaq	vlan_member(%rip), %rax
	movl	(%rax,%rdx,4), %r12d
	movl	np(%rip), %ebx
	movl	%ebx, 4(%rsp)
	testl	%ebx, %ebx
	js	.L694
	leaq	port(%rip), %rax
	leal	1(%rbx), %edx
	movl	(%rsp), %ecx
	movl	$0, %ebp
	movl	$1, %edi
	jmp	.L578
.L747:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	76(%rdx,%rax), %ebx
	movl	%ebx, %esi
	movq	%r12, %rdi
	call	fdb_find
	testq	%rax, %rax
	je	.L573
	cmpl	$0, 4(%rax)
	jne	.L572
	movl	$1, %edx
	movl	%r15d, %ecx
	sall	%cl, %edx
	movl	%edx, 28(%rax)
	movl	$1, 8(%rax)
	movq	now_cyc(%rip), %rdx
	movq	%rdx, 32(%rax)
	jmp	.L572
.L573:
	movl	$1, %edx
	movl	%r15d, %ecx
	sall	%cl, %edx
	movl	$0, %ecx
	movl	%ebx, %esi
	movq	%r12, %rdi
	call	fdb_insert
	testl	%eax, %eax
	je	.L572
	addl	$1, learn_drops(%rip)
	jmp	.L572
.L574:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movslq	76(%rdx,%rax), %rdx
	leaq	vlan_member(%rip), %rax
	movl	(%rax,%rdx,4), %r8d
	jmp	.L575
.L577:
	addl	$1, %ecx
	addq	$304, %rax
	cmpl	%edx, %ecx
	je	.L576
.L578:
	testb	$1, (%rax)
	je	.L577
	movl	%edi, %esi
	sall	%cl, %esi
	orl	%esi, %ebp
	jmp	.L577
.L694:
	movl	$0, %ebp
.L576:
	movl	$-2, %eax
	movl	%r15d, %ecx
	roll	%cl, %eax
	movl	%eax, 24(%rsp)
	andl	%eax, %r12d
	andl	%r8d, %r12d
	andl	%r12d, %ebp
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	%ebp, 104(%r13,%rax)
	call	port_up_mask
	andl	%r12d, %eax
	movl	%eax, %edx
	movl	4(%rsp), %eax
	cmpl	%eax, %r15d
	je	.L748
.L579:
	movslq	%r14d, %rcx
	leaq	(%rcx,%rcx), %rax
	leaq	(%rax,%rcx), %rsi
	salq	$6, %rsi
	movl	%edx, 100(%r13,%rsi)
	movl	92(%r13,%rsi), %edi
	testl	%edi, %edi
	js	.L588
	movslq	%edi, %rax
	salq	$4, %rax
	leaq	psfp(%rip), %rdx
	movl	(%rdx,%rax), %eax
	testl	$65536, %eax
	je	.L581
	testb	$-128, %ah
	jne	.L749
.L581:
	movslq	%edi, %rax
	salq	$4, %rax
	leaq	psfp(%rip), %rdx
	movl	(%rdx,%rax), %eax
	testl	$65536, %eax
	je	.L584
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	cmpl	$0, 100(%rdx,%rax)
	jne	.L585
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	cmpl	$0, 104(%rdx,%rax)
	je	.L584
.L585:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movq	16(%rdx,%rax), %rdx
	movslq	%edi, %rsi
	salq	$4, %rsi
	leaq	psfp(%rip), %rax
	addq	%rax, %rsi
	call	vb_meter_color@PLT
	cmpl	$2, %eax
	je	.L750
	testl	%eax, %eax
	js	.L587
	leaq	infl(%rip), %rdi
	movslq	%r14d, %rcx
	leaq	(%rcx,%rcx), %rdx
	leaq	(%rdx,%rcx), %rsi
	salq	$6, %rsi
	movl	%eax, 184(%rdi,%rsi)
	movl	$1, 188(%rdi,%rsi)
.L587:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	92(%rdx,%rax), %ebp
	testl	%ebp, %ebp
	jns	.L687
	jmp	.L588
.L748:
	movl	$-2, %eax
	movzbl	4(%rsp), %ecx
	roll	%cl, %eax
	andl	%eax, %edx
	movslq	%r14d, %rcx
	leaq	(%rcx,%rcx,2), %rcx
	salq	$6, %rcx
	andl	%eax, %ebp
	leaq	infl(%rip), %rax
	movl	%ebp, 104(%rax,%rcx)
	jmp	.L579
.L749:
	shrl	$11, %eax
	andl	$15, %eax
	movl	%eax, %r12d
	leaq	infl(%rip), %rdx
	movq	120(%rdx,%rsi), %rbp
	leaq	104(%rsp), %rbx
	leaq	300(%rbp), %rsi
	movq	%rbx, %rdx
	movl	4(%rsp), %edi
	call	gate_at
	movl	%eax, 48(%rsp)
	leaq	-50(%rbp), %rsi
	movq	%rbx, %rdx
	movl	4(%rsp), %edi
	call	gate_at
	movl	%eax, 40(%rsp)
	leaq	1500(%rbp), %rsi
	movq	%rbx, %rdx
	movl	4(%rsp), %edi
	call	gate_at
	movl	40(%rsp), %ebx
	xorl	%eax, %ebx
	btl	%r12d, %ebx
	jc	.L751
.L582:
	movl	48(%rsp), %eax
	btl	%r12d, %eax
	jnc	.L752
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	92(%rdx,%rax), %edi
	testl	%edi, %edi
	jns	.L581
	jmp	.L588
.L751:
	movq	%rbp, %rcx
	movl	%r12d, %edx
	movl	%r15d, %esi
	leaq	.LC28(%rip), %rdi
	movl	$0, %eax
	call	fail
	jmp	.L582
.L752:
	leaq	infl(%rip), %rsi
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	$1, 52(%rsi,%rcx)
	movl	$4, 56(%rsi,%rcx)
	jmp	.L546
.L750:
	leaq	infl(%rip), %rsi
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	$1, 52(%rsi,%rcx)
	movl	$6, 56(%rsi,%rcx)
	jmp	.L546
.L781:
	movl	24(%r12), %ebx
	call	port_up_mask
	movl	%eax, %edi
	leaq	infl(%rip), %rsi
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	24(%rsp), %r11d
	andl	%ebx, %r11d
	movl	%r11d, %ebx
	andl	%edi, %ebx
	movl	%ebx, 100(%rsi,%rcx)
	cmpl	$0, 84(%rsi,%rcx)
	jne	.L588
	movl	28(%r12), %eax
	movl	%eax, 108(%rsi,%rcx)
	addl	$1, %eax
	andl	$65535, %eax
	movl	%eax, 28(%r12)
	jmp	.L588
.L782:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	cmpl	$0, 84(%rdx,%rax)
	je	.L588
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	88(%rdx,%rax), %r15d
	movl	$1, %edx
	movl	%r15d, %esi
	movq	%r12, %rdi
	call	frer_class_at
	movl	%eax, %edx
	cmpl	$2, %eax
	je	.L753
	leaq	recs(%rip), %rax
	leaq	5120(%rax), %rcx
	movl	(%rsp), %ebx
	movl	%ebx, 4(%rsp)
	movl	4(%rsp), %esi
	cmpl	$1, %edx
	jne	.L593
	leaq	infl(%rip), %rsi
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	$1, 52(%rsi,%rcx)
	movl	$7, 56(%rsi,%rcx)
	addq	$1, 64(%r12)
	jmp	.L546
.L753:
	leaq	infl(%rip), %rsi
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	$1, 52(%rsi,%rcx)
	movl	$8, 56(%rsi,%rcx)
	addq	$1, 80(%r12)
	jmp	.L546
.L592:
	addq	$20, %rax
	cmpq	%rcx, %rax
	je	.L754
.L593:
	cmpl	$0, 12(%rax)
	je	.L592
	cmpl	%ebp, (%rax)
	jne	.L592
	cmpl	4(%rax), %r15d
	jne	.L592
	addl	$1, %esi
	jmp	.L592
.L754:
	movl	%esi, 4(%rsp)
	cmpl	$1, %esi
	jg	.L755
	cmpl	$1, 4(%rsp)
	movl	$1, %esi
	sbbl	$-1, %esi
	leaq	infl(%rip), %rdi
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	%esi, 96(%rdi,%rcx)
	movl	(%rdi,%rcx), %esi
	leaq	12+recs(%rip), %rax
	movl	(%rsp), %edx
.L598:
	cmpl	$0, (%rax)
	je	.L756
	addl	$1, %edx
	addq	$20, %rax
	cmpl	$256, %edx
	jne	.L598
	leaq	.LC29(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$-1, (%rsp)
	jmp	.L597
.L755:
	leaq	infl(%rip), %rsi
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	$1, 52(%rsi,%rcx)
	movl	$7, 56(%rsi,%rcx)
	addq	$1, 64(%r12)
	jmp	.L546
.L756:
	movl	%edx, (%rsp)
	leaq	recs(%rip), %rcx
	movslq	%edx, %rdx
	leaq	0(,%rdx,4), %rax
	leaq	(%rax,%rdx), %rdi
	movl	$1, 12(%rcx,%rdi,4)
	movl	%ebp, (%rcx,%rdi,4)
	movl	%r15d, 4(%rcx,%rdi,4)
	movl	%esi, 8(%rcx,%rdi,4)
.L597:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	(%rsp), %ebx
	movl	%ebx, 112(%rdx,%rax)
	cmpl	$0, 4(%rsp)
	jne	.L588
	cmpl	$0, 32(%r12)
	jne	.L599
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movzwl	40(%r12), %ebx
	cmpw	%bx, 88(%rdx,%rax)
	js	.L588
.L599:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	88(%rdx,%rax), %eax
	movl	%eax, 40(%r12)
	jmp	.L588
.L600:
	cmpl	$0, adm_on(%rip)
	je	.L546
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	52(%rdx,%rax), %ebx
	testl	%ebx, %ebx
	jne	.L546
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	4(%rdx,%rax), %ebp
	movslq	%ebp, %rax
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,2), %rax
	salq	$4, %rax
	leaq	port(%rip), %rdx
	movl	20(%rdx,%rax), %r12d
	cmpl	$0, ninfl(%rip)
	jle	.L602
	leaq	.LC30(%rip), %r15
	movl	%r14d, (%rsp)
	movq	16(%rsp), %r14
	movl	%r12d, 4(%rsp)
	movq	32(%rsp), %r12
	jmp	.L604
.L603:
	addl	$1, %ebx
	addq	$192, %r14
	cmpl	ninfl(%rip), %ebx
	jge	.L757
.L604:
	cmpq	%r14, %r12
	je	.L603
	cmpl	$0, 128(%r14)
	je	.L603
	movl	4(%r14), %esi
	movl	%ebp, %edx
	movq	%r15, %rdi
	movl	$0, %eax
	call	fail
	jmp	.L603
.L757:
	movl	(%rsp), %r14d
	movl	4(%rsp), %r12d
.L602:
	leaq	infl(%rip), %rsi
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	$1, 128(%rsi,%rcx)
	movl	$-1, 144(%rsi,%rcx)
	movl	cells_free(%rip), %eax
	testl	%eax, %eax
	je	.L758
	andl	$2047, %r12d
	movslq	%ebp, %rdx
	leaq	cells_port(%rip), %rcx
	movl	(%rcx,%rdx,4), %edx
	cmpl	%edx, %r12d
	jle	.L759
	addl	$1, %edx
	movslq	%ebp, %rcx
	leaq	cells_port(%rip), %rsi
	movl	%edx, (%rsi,%rcx,4)
	subl	$1, %eax
	movl	%eax, cells_free(%rip)
	movslq	%r14d, %rcx
	leaq	(%rcx,%rcx,2), %rcx
	salq	$6, %rcx
	leaq	infl(%rip), %rsi
	movl	$1, 136(%rsi,%rcx)
	cmpl	%edx, %r12d
	jle	.L705
	testl	%eax, %eax
	jne	.L607
.L705:
	movl	%ebp, %esi
	leaq	.LC31(%rip), %rdi
	movl	$0, %eax
	call	fail
.L607:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	64(%rdx,%rax), %r12d
	movl	%r12d, %edi
	call	class_grants
	testl	%eax, %eax
	jne	.L609
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	$10, 132(%rdx,%rax)
	jmp	.L546
.L758:
	movl	$10, 132(%rsi,%rcx)
	jmp	.L546
.L759:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	$9, 132(%rdx,%rax)
	jmp	.L546
.L609:
	leaq	cells_cls(%rip), %rdi
	movslq	%r12d, %r8
	leaq	infl(%rip), %rsi
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	136(%rsi,%rcx), %ebx
	addl	(%rdi,%r8,4), %ebx
	movl	%ebx, (%rdi,%r8,4)
	movl	$1, 140(%rsi,%rcx)
	call	shared_pool
	movl	%eax, %r9d
	movslq	%ebp, %rdx
	leaq	cells_port(%rip), %rax
	movl	(%rax,%rdx,4), %ecx
	movl	%ebx, %r8d
	movl	%r12d, %edx
	movl	%ebp, %esi
	leaq	.LC32(%rip), %rdi
	movl	$0, %eax
	call	note
	jmp	.L546
.L613:
	movl	$1, %edx
	movl	$59, %esi
	movl	(%rsp), %edi
	call	vb_stats_add@PLT
	jmp	.L612
.L615:
	addq	$8, %rax
	cmpq	%rax, %rcx
	je	.L618
.L617:
	movq	(%rax), %rdx
	cmpl	$0, 16(%rdx)
	jne	.L615
	cmpl	$0, 12(%rdx)
	jne	.L615
.L616:
	movl	$1, %eax
	movzbl	(%rsp), %ecx
	sall	%cl, %eax
	orl	%eax, 164(%rbp)
	jmp	.L612
.L618:
	leaq	last_end_ptp(%rip), %rax
	movq	(%rax,%rbx,8), %rax
	addq	$1999, %rax
	cmpq	now_ptp(%rip), %rax
	jge	.L616
	cmpl	$0, (%r14)
	jne	.L616
	movl	$1, %eax
	movzbl	(%rsp), %ecx
	sall	%cl, %eax
	orl	%eax, 160(%rbp)
.L612:
	addq	$1, %rbx
	addq	$10832, %r14
	addq	$304, %r12
	cmpl	%ebx, np(%rip)
	jle	.L760
.L620:
	movl	%ebx, %edi
	movl	%ebx, (%rsp)
	movl	100(%rbp), %eax
	btl	%ebx, %eax
	jnc	.L612
	movl	64(%rbp), %r15d
	movl	%r15d, %esi
	call	ct_queue_sdu
	testl	%eax, %eax
	je	.L613
	movl	(%r12), %eax
	testb	$1, %ah
	je	.L614
	btl	%r15d, %eax
	jnc	.L613
.L614:
	leaq	nexp(%rip), %rax
	movl	(%rax,%rbx,4), %edx
	testl	%edx, %edx
	jle	.L618
	leaq	expq(%rip), %rax
	movq	(%rax,%rbx,8), %rax
	movslq	%edx, %rdx
	leaq	(%rax,%rdx,8), %rcx
	jmp	.L617
.L760:
	movl	4(%rsp), %r14d
	movl	16(%rsp), %r15d
.L611:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	testb	$2, 8(%rdx,%rax)
	je	.L621
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movslq	4(%rdx,%rax), %rax
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,2), %rax
	salq	$4, %rax
	leaq	port(%rip), %rdx
	testb	$2, (%rdx,%rax)
	jne	.L761
.L621:
	movl	$0, %esi
	movq	32(%rsp), %rdi
	call	ct_judge
	jmp	.L540
.L761:
	leaq	104(%rsp), %rdx
	leaq	100(%rsp), %rsi
	movq	32(%rsp), %r12
	movq	%r12, %rdi
	call	ct_rtag
	cmpl	$0, np(%rip)
	jle	.L621
	leaq	infl(%rip), %rbx
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rbp
	salq	$6, %rbp
	jmp	.L624
.L623:
	addl	$1, %r15d
	cmpl	np(%rip), %r15d
	jge	.L621
.L624:
	movl	160(%rbx,%rbp), %eax
	orl	164(%rbx,%rbp), %eax
	btl	%r15d, %eax
	jnc	.L623
	movl	104(%rsp), %r8d
	movl	100(%rsp), %ecx
	movl	$0, %edx
	movl	%r15d, %esi
	movq	%r12, %rdi
	call	ct_push_stomp
	jmp	.L623
.L544:
	movslq	%r14d, %r12
	leaq	(%r12,%r12), %rbx
	leaq	(%rbx,%r12), %rax
	salq	$6, %rax
	leaq	(%rax,%r13), %r15
	movl	$1, %esi
	movq	%r15, %rdi
	call	ct_judge
	leaq	(%rbx,%r12), %rax
	salq	$6, %rax
	movslq	0(%r13,%rax), %rdx
	movq	frames(%rip), %rax
	movq	(%rax,%rdx,8), %rbp
	leaq	(%rbx,%r12), %rax
	salq	$6, %rax
	movl	4(%r13,%rax), %eax
	movl	%eax, (%rsp)
	leaq	(%rbx,%r12), %rax
	salq	$6, %rax
	movl	8(%r13,%rax), %eax
	movl	%eax, 32(%rsp)
	movq	%r15, %rdi
	call	rx_error
	movl	%eax, %esi
	movl	%eax, 4(%rsp)
	addq	%r12, %rbx
	salq	$6, %rbx
	cmpl	$0, 112(%r13,%rbx)
	js	.L625
	cmpl	$2, 96(%r13,%rbx)
	jne	.L625
	testl	%esi, %esi
	je	.L762
.L625:
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	$0, 148(%r13,%rcx)
	cmpl	$0, 188(%r13,%rcx)
	je	.L629
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movq	32(%r13,%rcx), %rcx
	movl	2100(%rbp), %ebx
	leal	-4(%rbx), %esi
	addq	%rdx, %rax
	salq	$6, %rax
	movl	$-1, %edi
	cmpl	$0, 52(%r13,%rax)
	jne	.L630
	leaq	(%rdx,%rdx,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	184(%rdx,%rax), %edi
.L630:
	movslq	%r14d, %r12
	leaq	(%r12,%r12), %rbx
	leaq	(%rbx,%r12), %rax
	salq	$6, %rax
	movl	92(%r13,%rax), %eax
	movl	%esi, %edx
	movl	%edi, %esi
	movl	%eax, %edi
	call	vb_meter_charge@PLT
	addq	%r12, %rbx
	salq	$6, %rbx
	movl	$0, 188(%r13,%rbx)
.L629:
	movl	2100(%rbp), %esi
	movq	%rbp, %rdi
	call	fcs_ok
	movl	%eax, %r8d
	movl	2100(%rbp), %edx
	movl	4(%rsp), %ecx
	movq	%rbp, %rsi
	movl	(%rsp), %edi
	call	vb_stats_rx@PLT
	movl	2100(%rbp), %edx
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	92(%r13,%rax), %eax
	movq	$0, 24(%rsp)
	testl	%eax, %eax
	js	.L631
	cltq
	leaq	frer(%rip), %rcx
	movq	(%rcx,%rax,8), %rax
	movq	%rax, 24(%rsp)
.L631:
	cmpl	$0, 4(%rsp)
	jne	.L763
	leal	-4(%rdx), %r12d
	movl	$1, %edx
	movl	$0, %esi
	movl	(%rsp), %edi
	call	count
	movl	np(%rip), %ebx
	cmpl	%ebx, (%rsp)
	je	.L764
	movslq	2100(%rbp), %rdx
	movl	$1, %esi
	movl	(%rsp), %edi
	call	count
	cmpl	%ebx, (%rsp)
	jge	.L636
	leaq	104(%rsp), %rcx
	leaq	100(%rsp), %rdx
	movl	2100(%rbp), %esi
	movq	%rbp, %rdi
	call	ptp_fields
	testl	%eax, %eax
	je	.L636
	movl	100(%rsp), %r8d
	cmpl	$3, %r8d
	jg	.L636
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movq	40(%rdx,%rax), %rdx
	movl	104(%rsp), %ecx
	movl	(%rsp), %esi
	movl	$0, %edi
	call	ts_push
	jmp	.L636
.L762:
	movl	ninfl(%rip), %ecx
	testl	%ecx, %ecx
	jle	.L625
	movq	16(%rsp), %rax
	movl	$0, %edx
	movq	%rax, %r8
	movq	%rbx, %rsi
	addq	%rax, %rsi
	jmp	.L628
.L626:
	addl	$1, %edx
	addq	$192, %rax
	cmpl	%ecx, %edx
	je	.L625
.L628:
	movq	%rax, %rbx
	cmpq	%rax, %r15
	je	.L626
	cmpl	$0, 48(%rax)
	je	.L626
	cmpl	$0, 112(%rax)
	js	.L626
	cmpl	$1, 96(%rax)
	jne	.L626
	movslq	%edx, %rdi
	leaq	(%rdi,%rdi,2), %rdi
	salq	$6, %rdi
	movq	88(%rsi), %r11
	cmpq	%r11, 88(%r8,%rdi)
	jne	.L626
	movq	24(%rax), %rdi
	leaq	32(%rdi), %r9
	movslq	%r14d, %rdi
	leaq	(%rdi,%rdi,2), %rdi
	salq	$6, %rdi
	leaq	infl(%rip), %r10
	cmpq	24(%r10,%rdi), %r9
	jge	.L626
	testq	%rax, %rax
	je	.L625
	movslq	%r14d, %r14
	leaq	(%r14,%r14), %rbp
	leaq	0(%rbp,%r14), %rax
	salq	$6, %rax
	movl	88(%r13,%rax), %ecx
	leaq	0(%rbp,%r14), %rax
	salq	$6, %rax
	movl	92(%r13,%rax), %edx
	movl	4(%rbx), %r8d
	movl	(%rsp), %esi
	leaq	.LC33(%rip), %rdi
	movl	$0, %eax
	call	note
	leaq	0(%rbp,%r14), %rax
	salq	$6, %rax
	movl	$1, 148(%r13,%rax)
	movl	(%rbx), %edx
	leaq	0(%rbp,%r14), %rax
	salq	$6, %rax
	movl	%edx, 152(%r13,%rax)
	movl	4(%rbx), %eax
	addq	%r14, %rbp
	salq	$6, %rbp
	movl	%eax, 156(%r13,%rbp)
.L540:
	movl	ninfl(%rip), %ebx
	testl	%ebx, %ebx
	jle	.L541
	leaq	infl(%rip), %rax
	movq	%rax, 16(%rsp)
	movq	%rax, %r12
	movl	$0, %ebp
	movabsq	$9223372036854775807, %r15
	movl	$0, (%rsp)
	movl	$-1, %r14d
	jmp	.L543
.L763:
	movl	$1, %edx
	movl	4(%rsp), %esi
	movl	(%rsp), %ebx
	movl	%ebx, %edi
	call	count
	movl	$1, %esi
	movl	%ebx, %edi
	call	count_drop
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	112(%r13,%rax), %eax
	testl	%eax, %eax
	js	.L633
	cltq
	leaq	(%rax,%rax,4), %rdx
	leaq	recs(%rip), %rax
	movl	$0, 12(%rax,%rdx,4)
.L633:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	0(%r13,%rax), %edx
	movl	4(%rsp), %ecx
	movl	(%rsp), %esi
	leaq	.LC34(%rip), %rdi
	movl	$0, %eax
	call	note
.L634:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	cmpl	$0, 128(%r13,%rax)
	je	.L685
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	144(%r13,%rax), %eax
	testl	%eax, %eax
	js	.L684
	cltq
	leaq	(%rax,%rax,2), %rdx
	leaq	crecs(%rip), %rax
	cmpl	$0, 20(%rax,%rdx,8)
	jg	.L685
.L684:
	leaq	infl(%rip), %rbp
	movslq	%r14d, %r12
	leaq	(%r12,%r12), %rbx
	leaq	(%rbx,%r12), %rax
	salq	$6, %rax
	movl	140(%rbp,%rax), %ecx
	leaq	(%rbx,%r12), %rax
	salq	$6, %rax
	movl	136(%rbp,%rax), %edx
	leaq	(%rbx,%r12), %rax
	salq	$6, %rax
	movl	64(%rbp,%rax), %esi
	leaq	(%rbx,%r12), %rax
	salq	$6, %rax
	movl	4(%rbp,%rax), %edi
	call	cells_release
	addq	%r12, %rbx
	salq	$6, %rbx
	movl	144(%rbp,%rbx), %eax
	testl	%eax, %eax
	js	.L686
	cltq
	leaq	(%rax,%rax,2), %rdx
	leaq	crecs(%rip), %rax
	movl	$0, (%rax,%rdx,8)
.L686:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	$-1, 144(%rdx,%rax)
.L685:
	movl	ninfl(%rip), %eax
	leal	-1(%rax), %edx
	movl	%edx, ninfl(%rip)
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	addq	%r13, %rax
	movslq	%edx, %rdx
	leaq	(%rdx,%rdx,2), %rdx
	salq	$6, %rdx
	addq	%r13, %rdx
	movdqa	(%rdx), %xmm0
	movaps	%xmm0, (%rax)
	movdqa	16(%rdx), %xmm1
	movaps	%xmm1, 16(%rax)
	movdqa	32(%rdx), %xmm2
	movaps	%xmm2, 32(%rax)
	movdqa	48(%rdx), %xmm3
	movaps	%xmm3, 48(%rax)
	movdqa	64(%rdx), %xmm4
	movaps	%xmm4, 64(%rax)
	movdqa	80(%rdx), %xmm5
	movaps	%xmm5, 80(%rax)
	movdqa	96(%rdx), %xmm6
	movaps	%xmm6, 96(%rax)
	movdqa	112(%rdx), %xmm7
	movaps	%xmm7, 112(%rax)
	movdqa	128(%rdx), %xmm0
	movaps	%xmm0, 128(%rax)
	movdqa	144(%rdx), %xmm1
	movaps	%xmm1, 144(%rax)
	movdqa	160(%rdx), %xmm2
	movaps	%xmm2, 160(%rax)
	movdqa	176(%rdx), %xmm3
	movaps	%xmm3, 176(%rax)
	jmp	.L540
.L764:
	movslq	%r12d, %rdx
	movl	$1, %esi
	movl	(%rsp), %edi
	call	count
.L636:
	movl	32(%rsp), %eax
	andl	$2, %eax
	movl	%eax, 4(%rsp)
	setne	%al
	movzbl	%al, %eax
	movl	%eax, 48(%rsp)
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	60(%r13,%rax), %esi
	testl	%esi, %esi
	jne	.L765
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	52(%r13,%rax), %eax
	movl	%eax, 40(%rsp)
	testl	%eax, %eax
	jne	.L766
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	4(%rsp), %ebx
	orl	100(%r13,%rax), %ebx
	je	.L767
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	cmpl	$0, 128(%r13,%rax)
	jne	.L768
.L642:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	92(%r13,%rax), %eax
	testl	%eax, %eax
	js	.L651
	cltq
	salq	$4, %rax
	leaq	psfp(%rip), %rdx
	movl	(%rdx,%rax), %eax
	movl	%eax, %edx
	shrl	$16, %edx
	andl	$2047, %eax
	setne	%cl
	testb	%dl, %cl
	je	.L651
	cmpl	%eax, %r12d
	jg	.L769
.L651:
	movl	adm_on(%rip), %r12d
	testl	%r12d, %r12d
	jne	.L652
	movslq	(%rsp), %rax
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,2), %rax
	salq	$4, %rax
	leaq	port(%rip), %rdx
	movl	20(%rdx,%rax), %eax
	andl	$2047, %eax
	movl	%eax, %ecx
	je	.L770
	movl	2100(%rbp), %edx
	leal	250(%rdx), %eax
	addl	$123, %edx
	cmovns	%edx, %eax
	sarl	$7, %eax
	cmpl	%eax, %ecx
	jl	.L771
.L652:
	movq	24(%rsp), %rdi
	testq	%rdi, %rdi
	setne	%bl
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	cmpl	$0, 112(%rdx,%rax)
	js	.L671
	testb	%bl, %bl
	je	.L671
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movl	88(%rdx,%rax), %esi
	movl	$0, %edx
	call	frer_class_at
	cmpl	$1, %eax
	je	.L772
	movl	$1, 16(%rsp)
	cmpl	$2, %eax
	jne	.L674
	movq	24(%rsp), %rax
	addq	$1, 80(%rax)
	movl	$8, %esi
	movl	(%rsp), %edi
	call	count_drop
	jmp	.L689
.L765:
	movslq	np(%rip), %rax
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,2), %rax
	salq	$4, %rax
	leaq	port(%rip), %rdx
	movl	(%rdx,%rax), %eax
	testb	$1, %al
	je	.L634
	testb	$2, %al
	jne	.L634
	movl	48(%rsp), %edx
	movq	%r15, %rdi
	call	expect_cpu
	jmp	.L634
.L766:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	56(%rdx,%rax), %esi
	movl	(%rsp), %edi
	call	count_drop
	jmp	.L634
.L767:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	cmpl	$0, 168(%rdx,%rax)
	je	.L773
.L641:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	112(%rdx,%rax), %eax
	testl	%eax, %eax
	js	.L634
	cltq
	leaq	(%rax,%rax,4), %rdx
	leaq	recs(%rip), %rax
	movl	$0, 12(%rax,%rdx,4)
	jmp	.L634
.L773:
	movl	$3, %esi
	movl	(%rsp), %edi
	call	count_drop
	jmp	.L641
.L768:
	leaq	infl(%rip), %rdi
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movslq	(%rdi,%rcx), %rsi
	movq	frames(%rip), %rcx
	movq	(%rcx,%rsi,8), %r8
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	4(%rdi,%rcx), %esi
	movslq	%esi, %rcx
	leaq	(%rcx,%rcx,8), %r9
	leaq	(%rcx,%r9,2), %rcx
	salq	$4, %rcx
	leaq	port(%rip), %r9
	movl	20(%r9,%rcx), %ecx
	addq	%rdx, %rax
	salq	$6, %rax
	movl	132(%rdi,%rax), %ebx
	testl	%ebx, %ebx
	jne	.L643
	movl	2100(%r8), %eax
	leal	250(%rax), %edx
	addl	$123, %eax
	cmovs	%edx, %eax
	sarl	$7, %eax
	movl	%eax, 52(%rsp)
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx,2), %rdx
	salq	$6, %rdx
	movl	136(%rdi,%rdx), %edi
	cmpl	%edi, %eax
	jle	.L698
	andl	$2047, %ecx
	movl	%ecx, 56(%rsp)
	movslq	%esi, %r11
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx,2), %rdx
	salq	$6, %rdx
	leaq	infl(%rip), %rcx
	addq	%rdx, %rcx
	movq	%rcx, 32(%rsp)
	movq	%r15, 72(%rsp)
	movl	%r14d, 60(%rsp)
	movl	%ebx, 88(%rsp)
	movq	%rbp, 80(%rsp)
	movl	%r12d, 92(%rsp)
	movl	%esi, 64(%rsp)
	movl	%edi, %r14d
	movl	%eax, 68(%rsp)
	movq	%r11, %r15
.L647:
	movl	cells_free(%rip), %ebp
	testl	%ebp, %ebp
	je	.L645
	leaq	cells_port(%rip), %rax
	movl	(%rax,%r15,4), %r12d
	cmpl	%r12d, 56(%rsp)
	jle	.L645
	movq	32(%rsp), %rax
	movl	64(%rax), %ebx
	movl	%ebx, %edi
	call	class_grants
	testl	%eax, %eax
	je	.L645
	addl	$1, %r12d
	leaq	cells_port(%rip), %rax
	movl	%r12d, (%rax,%r15,4)
	movslq	%ebx, %rbx
	leaq	cells_cls(%rip), %rax
	addl	$1, (%rax,%rbx,4)
	subl	$1, %ebp
	movl	%ebp, cells_free(%rip)
	addl	$1, %r14d
	movq	32(%rsp), %rax
	movl	%r14d, 136(%rax)
	movl	52(%rsp), %eax
	cmpl	%eax, %r14d
	jne	.L647
	movq	72(%rsp), %r15
	movl	60(%rsp), %r14d
	movl	88(%rsp), %ebx
	movq	80(%rsp), %rbp
	movl	92(%rsp), %r12d
	movl	64(%rsp), %esi
.L644:
	leaq	crecs(%rip), %rax
.L650:
	cmpl	$0, (%rax)
	je	.L774
	addl	$1, %ebx
	addq	$24, %rax
	cmpl	$4096, %ebx
	jne	.L650
	leaq	.LC36(%rip), %rdi
	movl	$0, %eax
	call	fail
	jmp	.L642
.L645:
	movl	64(%rsp), %esi
	movl	%r14d, %ebx
	movl	60(%rsp), %r14d
	movl	68(%rsp), %eax
	addl	$1, %ebx
	movl	%ebx, %edx
	movl	%eax, %ecx
	leaq	.LC35(%rip), %rdi
	movl	$0, %eax
	call	note
	movl	$13, %ebx
.L643:
	movl	%ebx, %esi
	movl	(%rsp), %edi
	call	count_drop
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	112(%rdx,%rax), %eax
	testl	%eax, %eax
	js	.L634
	cltq
	leaq	(%rax,%rax,4), %rdx
	leaq	recs(%rip), %rax
	movl	$0, 12(%rax,%rdx,4)
	jmp	.L634
.L698:
	movl	%edi, 52(%rsp)
	jmp	.L644
.L774:
	leaq	crecs(%rip), %rdi
	movslq	%ebx, %rcx
	leaq	(%rcx,%rcx), %rax
	leaq	(%rax,%rcx), %rdx
	movl	$1, (%rdi,%rdx,8)
	movl	%esi, 4(%rdi,%rdx,8)
	movq	%rdx, %r10
	leaq	infl(%rip), %rsi
	movslq	%r14d, %r8
	leaq	(%r8,%r8), %rdx
	leaq	(%rdx,%r8), %r9
	salq	$6, %r9
	movl	64(%rsi,%r9), %r9d
	movl	%r9d, 8(%rdi,%r10,8)
	movl	52(%rsp), %r11d
	movl	%r11d, 12(%rdi,%r10,8)
	leaq	(%rdx,%r8), %r9
	salq	$6, %r9
	movl	140(%rsi,%r9), %r9d
	movl	%r9d, 16(%rdi,%r10,8)
	movl	$0, 20(%rdi,%r10,8)
	leaq	(%rdx,%r8), %rax
	salq	$6, %rax
	movl	%ebx, 144(%rsi,%rax)
	jmp	.L642
.L769:
	movl	$5, %esi
	movl	(%rsp), %edi
	call	count_drop
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	112(%rdx,%rax), %eax
	testl	%eax, %eax
	js	.L634
	cltq
	leaq	(%rax,%rax,4), %rdx
	leaq	recs(%rip), %rax
	movl	$0, 12(%rax,%rdx,4)
	jmp	.L634
.L770:
	movl	$9, %esi
	movl	(%rsp), %edi
	call	count_drop
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	112(%rdx,%rax), %eax
	testl	%eax, %eax
	js	.L634
	cltq
	leaq	(%rax,%rax,4), %rdx
	leaq	recs(%rip), %rax
	movl	$0, 12(%rax,%rdx,4)
	jmp	.L634
.L771:
	movl	$13, %esi
	movl	(%rsp), %edi
	call	count_drop
	leaq	infl(%rip), %rcx
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rsi
	salq	$6, %rsi
	movl	176(%rcx,%rsi), %ebx
	leaq	(%rax,%rdx), %rsi
	salq	$6, %rsi
	movl	180(%rcx,%rsi), %ebp
	movl	4(%rcx,%rsi), %esi
	movl	ninfl(%rip), %eax
	testl	%eax, %eax
	jle	.L654
	cltq
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	movq	16(%rsp), %rdx
	addq	%rdx, %rax
	jmp	.L657
.L655:
	addq	$192, %rdx
	cmpq	%rax, %rdx
	je	.L654
.L657:
	cmpq	%rdx, %r15
	je	.L655
	cmpl	4(%rdx), %esi
	jne	.L655
	cmpl	$0, 48(%rdx)
	je	.L655
	jmp	.L656
.L654:
	movl	np(%rip), %r8d
	movl	$0, %edi
	leaq	nexp(%rip), %r10
	leaq	expq(%rip), %r9
	testl	%r8d, %r8d
	jns	.L658
	jmp	.L659
.L660:
	addq	$8, %rax
	cmpq	%rcx, %rax
	je	.L663
.L661:
	movq	(%rax), %rdx
	cmpl	$0, 16(%rdx)
	jne	.L660
	cmpl	$0, 48(%rdx)
	jne	.L660
	cmpl	28(%rdx), %esi
	jne	.L660
.L656:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	(%rdx,%rax), %edx
	leaq	.LC39(%rip), %rdi
	movl	$0, %eax
	call	fail
.L659:
	leaq	infl(%rip), %rsi
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	(%rsi,%rcx), %edi
	movl	4(%rsi,%rcx), %esi
	movl	%ebp, %r8d
	movl	%ebx, %ecx
	movl	%edi, %edx
	leaq	.LC37(%rip), %rdi
	movl	$0, %eax
	call	note
	leaq	104(%rsp), %rdx
	leaq	100(%rsp), %rsi
	movq	%r15, %rdi
	call	ct_rtag
	cmpl	$0, np(%rip)
	jg	.L667
.L664:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	cmpl	$0, 112(%rdx,%rax)
	js	.L670
	cmpq	$0, 24(%rsp)
	je	.L670
	orl	%ebx, %ebp
	je	.L670
	testl	%ebx, %ebx
	je	.L775
	leaq	infl(%rip), %rbp
	movslq	%r14d, %r12
	leaq	(%r12,%r12), %rbx
	leaq	(%rbx,%r12), %rax
	salq	$6, %rax
	movl	88(%rbp,%rax), %esi
	movq	24(%rsp), %r15
	movq	%r15, %rdi
	call	frer_commit
	leaq	(%rbx,%r12), %rax
	salq	$6, %rax
	movslq	88(%rbp,%rax), %rax
	addb	$1, 112(%r15,%rax)
.L670:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	112(%rdx,%rax), %eax
	testl	%eax, %eax
	js	.L634
	cltq
	leaq	(%rax,%rax,4), %rdx
	leaq	recs(%rip), %rax
	movl	$0, 12(%rax,%rdx,4)
	jmp	.L634
.L663:
	addq	$1, %rdi
	cmpl	%edi, %r8d
	jl	.L659
.L658:
	movl	(%r10,%rdi,4), %edx
	testl	%edx, %edx
	jle	.L663
	movq	(%r9,%rdi,8), %rax
	movslq	%edx, %rdx
	leaq	(%rax,%rdx,8), %rcx
	jmp	.L661
.L776:
	movl	$0, %r8d
	movl	104(%rsp), %ecx
	movl	100(%rsp), %edx
	movl	%r12d, %esi
	movq	%r15, %rdi
	call	expect_copy
.L666:
	addl	$1, %r12d
	cmpl	np(%rip), %r12d
	jge	.L664
.L667:
	btl	%r12d, %ebx
	jc	.L776
	btl	%r12d, %ebp
	jnc	.L666
	movl	$1, %r8d
	movl	104(%rsp), %ecx
	movl	100(%rsp), %edx
	movl	%r12d, %esi
	movq	%r15, %rdi
	call	expect_copy
	jmp	.L666
.L775:
	movq	%rdx, %rsi
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movl	88(%rsi,%rcx), %ecx
	addq	%rdx, %rax
	salq	$6, %rax
	movl	92(%rsi,%rax), %esi
	movl	%ecx, %edx
	leaq	.LC38(%rip), %rdi
	movl	$0, %eax
	call	fail
	jmp	.L670
.L772:
	movq	24(%rsp), %rax
	addq	$1, 64(%rax)
	movl	$7, %esi
	movl	(%rsp), %edi
	call	count_drop
	jmp	.L689
.L671:
	cmpq	$0, 24(%rsp)
	je	.L701
	movl	40(%rsp), %eax
	movl	%eax, 16(%rsp)
.L674:
	movq	24(%rsp), %rax
	movl	12(%rax), %eax
	cmpl	$2, %eax
	je	.L777
	movl	40(%rsp), %esi
	movl	%esi, (%rsp)
	movl	%esi, %ebp
	cmpl	$3, %eax
	jne	.L675
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	84(%rdx,%rax), %ebp
	movl	%ebp, (%rsp)
	testl	%ebp, %ebp
	je	.L675
	movq	24(%rsp), %rax
	cmpl	$0, 20(%rax)
	sete	%bpl
	movzbl	%bpl, %ebp
	addl	%ebp, %ebp
	movl	%esi, (%rsp)
	jmp	.L675
.L777:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	108(%rdx,%rax), %eax
	movl	%eax, (%rsp)
	movl	$1, %ebp
	testl	%eax, %eax
	jns	.L675
	movl	40(%rsp), %ebp
	movl	%ebp, (%rsp)
	jmp	.L675
.L701:
	movl	40(%rsp), %ebp
	movl	%ebp, 16(%rsp)
	movl	%ebp, (%rsp)
.L675:
	cmpl	$0, 4(%rsp)
	je	.L677
	leaq	infl(%rip), %rsi
	movslq	%r14d, %rcx
	leaq	(%rcx,%rcx), %rax
	leaq	(%rax,%rcx), %rdx
	salq	$6, %rdx
	movq	%rdx, %rax
	movl	100(%rsi,%rdx), %edx
	orl	104(%rsi,%rax), %edx
	movl	%edx, %r12d
.L678:
	movl	np(%rip), %eax
	testl	%eax, %eax
	js	.L679
	movl	%r14d, 4(%rsp)
	movb	%bl, 32(%rsp)
	movl	48(%rsp), %ebx
	movl	40(%rsp), %r14d
	jmp	.L682
.L677:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	100(%rdx,%rax), %r12d
	jmp	.L678
.L779:
	movl	%ebx, %edx
	movl	$0, %esi
	movq	%r15, %rdi
	call	expect_cpu
.L680:
	addl	$1, %r14d
	movl	np(%rip), %eax
	cmpl	%r14d, %eax
	jl	.L778
.L682:
	btl	%r14d, %r12d
	jnc	.L680
	cmpl	%eax, %r14d
	je	.L779
	movl	%ebx, %r8d
	movl	(%rsp), %ecx
	movl	%ebp, %edx
	movl	%r14d, %esi
	movq	%r15, %rdi
	call	expect_copy
	jmp	.L680
.L778:
	movl	4(%rsp), %r14d
	movzbl	32(%rsp), %ebx
.L679:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	cmpl	$0, 112(%rdx,%rax)
	js	.L683
	testb	%bl, %bl
	jne	.L780
.L683:
	cmpl	$0, 16(%rsp)
	je	.L634
.L689:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	112(%rdx,%rax), %eax
	testl	%eax, %eax
	js	.L634
	cltq
	leaq	(%rax,%rax,4), %rdx
	leaq	recs(%rip), %rax
	movl	$0, 12(%rax,%rdx,4)
	jmp	.L634
.L780:
	movq	%rdx, %r12
	movslq	%r14d, %rbp
	leaq	(%rbp,%rbp), %rbx
	leaq	(%rbx,%rbp), %rax
	salq	$6, %rax
	movl	88(%rdx,%rax), %esi
	movq	24(%rsp), %r15
	movq	%r15, %rdi
	call	frer_commit
	addq	%rbp, %rbx
	salq	$6, %rbx
	movslq	88(%r12,%rbx), %rax
	addb	$1, 112(%r15,%rax)
	jmp	.L683
.L541:
	movq	8(%rsp), %rax
	movq	%rax, now_cyc(%rip)
	movq	%rax, %rdi
	call	vb_latent_poll@PLT
	addq	$120, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L584:
	.cfi_restore_state
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	92(%rdx,%rax), %ebp
.L687:
	movslq	%ebp, %rax
	leaq	frer(%rip), %rdx
	movq	(%rdx,%rax,8), %r12
	testq	%r12, %r12
	je	.L588
	movl	12(%r12), %eax
	cmpl	$2, %eax
	je	.L781
	cmpl	$3, %eax
	je	.L782
.L588:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	cmpl	$0, 100(%r13,%rax)
	jne	.L600
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	cmpl	$0, 104(%rdx,%rax)
	jne	.L600
	movq	%rdx, %rcx
	movslq	%r14d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rsi
	salq	$6, %rsi
	movl	$1, 52(%rcx,%rsi)
	leaq	(%rax,%rdx), %rsi
	salq	$6, %rsi
	movl	$3, 56(%rcx,%rsi)
	movl	112(%rcx,%rsi), %eax
	testl	%eax, %eax
	js	.L546
	cltq
	leaq	(%rax,%rax,4), %rdx
	leaq	recs(%rip), %rax
	movl	$0, 12(%rax,%rdx,4)
	movl	$-1, 112(%rcx,%rsi)
	jmp	.L546
.L746:
	movslq	%r14d, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$6, %rax
	leaq	infl(%rip), %rdx
	movl	$-1, 92(%rdx,%rax)
	jmp	.L571
	.cfi_endproc
.LFE119:
	.size	m_advance, .-m_advance
	.section	.rodata.str1.8
	.align 8
.LC40:
	.string	"port %d disabled, frame %d ignored"
	.align 8
.LC41:
	.string	"model ran out of in-flight frames"
	.text
	.globl	m_rx_frame
	.type	m_rx_frame, @function
m_rx_frame:
.LFB120:
	.cfi_startproc
	testb	$4, %dl
	jne	.L792
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movl	%edi, %r9d
	movq	%rcx, %r10
	movslq	%esi, %rax
	movq	frames(%rip), %rcx
	movq	(%rcx,%rax,8), %rbp
	movslq	%edi, %rax
	leaq	(%rax,%rax,8), %rcx
	leaq	(%rax,%rcx,2), %rax
	salq	$4, %rax
	leaq	port(%rip), %rcx
	movl	(%rcx,%rax), %eax
	testb	$1, %al
	je	.L785
	testb	$2, %al
	jne	.L785
	movl	ninfl(%rip), %r11d
	cmpl	$4095, %r11d
	jg	.L795
	leal	1(%r11), %eax
	movl	%eax, ninfl(%rip)
	movslq	%r11d, %r12
	leaq	(%r12,%r12), %rbx
	leaq	(%rbx,%r12), %r14
	salq	$6, %r14
	leaq	infl(%rip), %r13
	addq	%r13, %r14
	movl	$24, %ecx
	movl	$0, %eax
	movq	%r14, %rdi
	rep stosq
	leaq	(%rbx,%r12), %rax
	salq	$6, %rax
	movl	%esi, 0(%r13,%rax)
	leaq	(%rbx,%r12), %rax
	salq	$6, %rax
	movl	%r9d, 4(%r13,%rax)
	leaq	(%rbx,%r12), %rax
	salq	$6, %rax
	movl	%edx, 8(%r13,%rax)
	movq	%r10, 16(%r13,%rax)
	movl	$0, %edi
	cmpl	%r9d, np(%rip)
	jle	.L788
	movslq	%r9d, %r9
	leaq	(%r9,%r9,8), %rax
	leaq	(%r9,%rax,2), %rax
	salq	$4, %rax
	leaq	port(%rip), %rdx
	movzwl	12(%rdx,%rax), %edi
.L788:
	leaq	infl(%rip), %rsi
	movslq	%r11d, %rdx
	leaq	(%rdx,%rdx), %rax
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movq	%r8, %r9
	subq	%rdi, %r9
	movq	%r9, 40(%rsi,%rcx)
	leaq	(%rax,%rdx), %rcx
	salq	$6, %rcx
	movq	%r8, 120(%rsi,%rcx)
	leaq	15(%r10), %rcx
	addq	%rdx, %rax
	salq	$6, %rax
	movq	%rcx, 24(%rsi,%rax)
	movl	2100(%rbp), %edx
	leal	3(%rdx), %eax
	testl	%edx, %edx
	cmovns	%edx, %eax
	sarl	$2, %eax
	addl	$1, %eax
	sall	$6, %eax
	movslq	%eax, %rdx
	imulq	$1374389535, %rdx, %rdx
	sarq	$35, %rdx
	sarl	$31, %eax
	subl	%eax, %edx
	movslq	%edx, %rax
	leaq	1(%r10,%rax), %rax
	cmpq	%rax, %rcx
	jge	.L789
	movslq	%r11d, %r11
	leaq	(%r11,%r11,2), %rdx
	salq	$6, %rdx
	movq	%rax, 32(%rsi,%rdx)
	jmp	.L783
.L785:
	movl	%esi, %edx
	movl	%r9d, %esi
	leaq	.LC40(%rip), %rdi
	movl	$0, %eax
	call	note
.L783:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
.L795:
	.cfi_restore_state
	leaq	.LC41(%rip), %rdi
	movl	$0, %eax
	call	fail
	jmp	.L783
.L789:
	movslq	%r11d, %r11
	leaq	(%r11,%r11,2), %rax
	salq	$6, %rax
	addq	$16, %r10
	leaq	infl(%rip), %rdx
	movq	%r10, 32(%rdx,%rax)
	jmp	.L783
.L792:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	.cfi_restore 14
	ret
	.cfi_endproc
.LFE120:
	.size	m_rx_frame, .-m_rx_frame
	.globl	m_inject
	.type	m_inject, @function
m_inject:
.LFB121:
	.cfi_startproc
	movl	ninfl(%rip), %eax
	cmpl	$4095, %eax
	jg	.L805
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$56, %rsp
	.cfi_def_cfa_offset 112
	movl	%edi, %r8d
	movl	%esi, %ebx
	movq	%rdx, %rsi
	movq	%rcx, %rbp
	movl	np(%rip), %r15d
	movslq	%r15d, %rdx
	leaq	(%rdx,%rdx,8), %rcx
	leaq	(%rdx,%rcx,2), %rdx
	salq	$4, %rdx
	leaq	port(%rip), %rcx
	movl	(%rcx,%rdx), %edx
	testb	$1, %dl
	je	.L796
	testb	$2, %dl
	jne	.L796
	movslq	%edi, %rdx
	movq	frames(%rip), %rcx
	movq	(%rcx,%rdx,8), %r13
	movl	2100(%r13), %r14d
	leal	-4(%r14), %r12d
	cmpl	$59, %r12d
	jle	.L808
	cmpl	$1996, %r12d
	jg	.L809
	testl	%ebx, %ebx
	js	.L810
	leal	1(%rax), %edx
	movl	%edx, ninfl(%rip)
	movslq	%eax, %r10
	leaq	(%r10,%r10), %rdx
	leaq	(%rdx,%r10), %r11
	salq	$6, %r11
	leaq	infl(%rip), %r9
	addq	%r9, %r11
	movl	$24, %ecx
	movl	$0, %eax
	movq	%r11, %rdi
	rep stosq
	leaq	(%rdx,%r10), %rax
	salq	$6, %rax
	movl	%r8d, (%r9,%rax)
	leaq	(%rdx,%r10), %rax
	salq	$6, %rax
	movl	%r15d, 4(%r9,%rax)
	leaq	(%rdx,%r10), %rax
	salq	$6, %rax
	movq	%rsi, 16(%r9,%rax)
	leaq	(%rdx,%r10), %rax
	salq	$6, %rax
	movq	%rbp, 40(%r9,%rax)
	leaq	(%rdx,%r10), %rax
	salq	$6, %rax
	movq	%rbp, 120(%r9,%rax)
	leaq	(%rdx,%r10), %rax
	salq	$6, %rax
	shrl	$24, %ebx
	andl	$1, %ebx
	movl	%ebx, 116(%r9,%rax)
	leaq	(%rdx,%r10), %rax
	salq	$6, %rax
	addq	$8, %rsi
	movq	%rsi, 24(%r9,%rax)
	movq	%rax, %rdx
	movabsq	$2305843009213693951, %rax
	movq	%rax, 32(%r9,%rdx)
	movl	%r8d, inj_pending(%rip)
	movl	$0, n_inj_copies(%rip)
.L796:
	addq	$56, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L808:
	.cfi_restore_state
	movl	$15, %esi
	movl	%r15d, %edi
	call	count_drop
	jmp	.L796
.L809:
	movl	$1, %edx
	movl	$11, %esi
	movl	%r15d, %edi
	call	count
	movl	$1, %esi
	movl	%r15d, %edi
	call	count_drop
	jmp	.L796
.L810:
	movl	%ebx, %eax
	sarl	$20, %eax
	andl	$7, %eax
	cltd
	idivl	ncls(%rip)
	movl	%edx, 28(%rsp)
	movslq	%r12d, %rax
	movq	%rax, (%rsp)
	leaq	(%rax,%rsi), %rdi
	movq	%rdi, 8(%rsp)
	movl	%ebx, %edi
	shrl	$24, %edi
	andl	$1, %edi
	movl	%edi, 40(%rsp)
	movl	$0, n_inj_copies(%rip)
	movl	$1, %edx
	movl	$0, %esi
	movl	%r15d, %edi
	call	count
	movq	(%rsp), %rdx
	movl	$1, %esi
	movl	%r15d, %edi
	call	count
	movq	%r13, 16(%rsp)
	movl	2100(%r13), %edx
	movl	$1, %r8d
	movl	$0, %ecx
	movq	%r13, %rsi
	movl	%r15d, %edi
	call	vb_stats_rx@PLT
	movl	np(%rip), %ecx
	movl	$-1, %eax
	sall	%cl, %eax
	notl	%eax
	andl	%eax, %ebx
	testl	%ecx, %ecx
	jle	.L796
	leal	0(,%r12,8), %eax
	cltq
	leaq	(%rax,%rbp), %rdi
	movq	%rdi, 32(%rsp)
	movl	$0, %ebp
	movl	(%rsp), %eax
	subl	$1, %eax
	shrl	$3, %eax
	movl	%eax, 44(%rsp)
	jmp	.L802
.L801:
	addl	$1, %ebp
	cmpl	%ebp, np(%rip)
	jle	.L796
.L802:
	btl	%ebp, %ebx
	jnc	.L801
	movl	$2200, %esi
	movl	$1, %edi
	call	calloc@PLT
	movq	%rax, %r15
	movl	%ebp, (%rax)
	movl	28(%rsp), %eax
	movl	%eax, 4(%r15)
	leaq	80(%r15), %rax
	movl	(%rsp), %edx
	movq	-8(%r13,%rdx), %rcx
	movq	%rcx, 72(%r15,%rdx)
	movl	44(%rsp), %ecx
	movq	%rax, %rdi
	movq	16(%rsp), %rsi
	rep movsq
	movl	%r12d, %esi
	movq	%rax, %rdi
	call	put_fcs
	movl	%r14d, 8(%r15)
	movl	$-1, 20(%r15)
	movl	$-1, 24(%r15)
	movl	np(%rip), %eax
	movl	%eax, 28(%r15)
	movq	8(%rsp), %rax
	movq	%rax, 56(%r15)
	movq	32(%rsp), %rax
	movq	%rax, 64(%r15)
	movl	40(%rsp), %eax
	movl	%eax, 36(%r15)
	movl	$-1, 40(%r15)
	movl	n_inj_copies(%rip), %eax
	leal	1(%rax), %edx
	movl	%edx, n_inj_copies(%rip)
	cltq
	leaq	inj_copies(%rip), %rdi
	movq	%r15, (%rdi,%rax,8)
	movq	%r15, %rsi
	movl	%ebp, %edi
	call	push_expected
	jmp	.L801
.L805:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	.cfi_restore 14
	.cfi_restore 15
	ret
	.cfi_endproc
.LFE121:
	.size	m_inject, .-m_inject
	.globl	m_inject_end
	.type	m_inject_end, @function
m_inject_end:
.LFB122:
	.cfi_startproc
	movq	%rdi, %rcx
	movl	n_inj_copies(%rip), %edx
	testl	%edx, %edx
	jle	.L812
	leaq	inj_copies(%rip), %rax
	movslq	%edx, %rdx
	leaq	(%rax,%rdx,8), %rdi
.L813:
	movq	(%rax), %rdx
	movq	%rcx, 56(%rdx)
	movq	%rsi, 64(%rdx)
	addq	$8, %rax
	cmpq	%rdi, %rax
	jne	.L813
.L812:
	movl	$0, n_inj_copies(%rip)
	movl	inj_pending(%rip), %r8d
	testl	%r8d, %r8d
	js	.L822
	movl	ninfl(%rip), %edx
	testl	%edx, %edx
	jle	.L822
	movl	np(%rip), %edi
	leaq	infl(%rip), %rax
	movslq	%edx, %rdx
	leaq	(%rdx,%rdx,2), %rdx
	salq	$6, %rdx
	addq	%rax, %rdx
	movabsq	$2305843009213693951, %r9
	jmp	.L823
.L829:
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	$-1, inj_pending(%rip)
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
.L825:
	.cfi_restore 3
	addq	$192, %rax
	cmpq	%rdx, %rax
	je	.L822
.L823:
	movq	%rax, %rsi
	cmpl	%edi, 4(%rax)
	jne	.L825
	cmpl	(%rax), %r8d
	jne	.L825
	cmpq	%r9, 32(%rax)
	jne	.L825
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
.L827:
	movq	24(%rsi), %r11
	leaq	1(%rcx), %rbx
	leaq	1(%r11), %r10
	cmpq	%rcx, %r11
	cmovle	%rbx, %r10
	movq	%r10, 32(%rsi)
.L815:
	addq	$192, %rax
	cmpq	%rdx, %rax
	je	.L829
	movq	%rax, %rsi
	cmpl	%edi, 4(%rax)
	jne	.L815
	cmpl	(%rax), %r8d
	jne	.L815
	cmpq	%r9, 32(%rax)
	jne	.L815
	jmp	.L827
.L822:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	movl	$-1, inj_pending(%rip)
	ret
	.cfi_endproc
.LFE122:
	.size	m_inject_end, .-m_inject_end
	.globl	m_port_optional
	.type	m_port_optional, @function
m_port_optional:
.LFB123:
	.cfi_startproc
	movslq	%edi, %rdx
	leaq	nexp(%rip), %rax
	cmpl	$0, (%rax,%rdx,4)
	jle	.L830
	movl	$0, %eax
	leaq	expq(%rip), %rsi
	movq	%rdx, %rdi
	leaq	nexp(%rip), %rcx
.L832:
	movq	(%rsi,%rdi,8), %rdx
	movq	(%rdx,%rax,8), %rdx
	movl	$1, 12(%rdx)
	addq	$1, %rax
	cmpl	%eax, (%rcx,%rdi,4)
	jg	.L832
.L830:
	ret
	.cfi_endproc
.LFE123:
	.size	m_port_optional, .-m_port_optional
	.globl	m_inflight_optional
	.type	m_inflight_optional, @function
m_inflight_optional:
.LFB124:
	.cfi_startproc
	movl	ninfl(%rip), %edx
	testl	%edx, %edx
	jle	.L834
	leaq	infl(%rip), %rax
	movslq	%edx, %rdx
	leaq	(%rdx,%rdx,2), %rdx
	salq	$6, %rdx
	addq	%rax, %rdx
.L836:
	orl	$2, 8(%rax)
	addq	$192, %rax
	cmpq	%rdx, %rax
	jne	.L836
.L834:
	ret
	.cfi_endproc
.LFE124:
	.size	m_inflight_optional, .-m_inflight_optional
	.globl	m_set_latency_bound
	.type	m_set_latency_bound, @function
m_set_latency_bound:
.LFB128:
	.cfi_startproc
	movq	%rdi, latency_bound(%rip)
	ret
	.cfi_endproc
.LFE128:
	.size	m_set_latency_bound, .-m_set_latency_bound
	.globl	m_gate_margin_min
	.type	m_gate_margin_min, @function
m_gate_margin_min:
.LFB129:
	.cfi_startproc
	movq	gate_margin_min(%rip), %rax
	ret
	.cfi_endproc
.LFE129:
	.size	m_gate_margin_min, .-m_gate_margin_min
	.globl	m_strict_gates
	.type	m_strict_gates, @function
m_strict_gates:
.LFB130:
	.cfi_startproc
	movl	%edi, strict_gates(%rip)
	ret
	.cfi_endproc
.LFE130:
	.size	m_strict_gates, .-m_strict_gates
	.globl	m_obs_clear
	.type	m_obs_clear, @function
m_obs_clear:
.LFB131:
	.cfi_startproc
	movslq	%edi, %rdi
	leaq	obs_count(%rip), %rax
	movl	$0, (%rax,%rdi,4)
	leaq	obs_nw(%rip), %rax
	movl	$0, (%rax,%rdi,4)
	ret
	.cfi_endproc
.LFE131:
	.size	m_obs_clear, .-m_obs_clear
	.globl	m_obs_time
	.type	m_obs_time, @function
m_obs_time:
.LFB132:
	.cfi_startproc
	movslq	%edi, %rcx
	leaq	obs_nw(%rip), %rax
	movl	(%rax,%rcx,4), %eax
	cmpl	$556, %eax
	jg	.L842
	movslq	%eax, %r8
	movq	%rcx, %rdi
	imulq	$557, %rcx, %rcx
	addq	%r8, %rcx
	leaq	obs_t(%rip), %r8
	movq	%rsi, (%r8,%rcx,8)
	addl	$1, %eax
	leaq	obs_nw(%rip), %rsi
	movl	%eax, (%rsi,%rdi,4)
	leaq	obs_n(%rip), %rax
	movl	%edx, (%rax,%rcx,4)
.L842:
	ret
	.cfi_endproc
.LFE132:
	.size	m_obs_time, .-m_obs_time
	.globl	m_obs_word
	.type	m_obs_word, @function
m_obs_word:
.LFB134:
	.cfi_startproc
	movl	%esi, %r9d
	movl	$0, %esi
	testl	%edx, %edx
	jle	.L844
	leaq	obs_count(%rip), %r8
	movslq	%edi, %rdi
	imulq	$2164, %rdi, %rax
	leaq	obs_buf(%rip), %r10
	addq	%rax, %r10
.L845:
	movl	(%r8,%rdi,4), %eax
	cmpl	$2163, %eax
	jg	.L844
	leal	1(%rax), %ecx
	movl	%ecx, (%r8,%rdi,4)
	cltq
	leal	0(,%rsi,8), %ecx
	movl	%r9d, %r11d
	sarl	%cl, %r11d
	movb	%r11b, (%r10,%rax)
	addl	$1, %esi
	cmpl	%esi, %edx
	jne	.L845
.L844:
	ret
	.cfi_endproc
.LFE134:
	.size	m_obs_word, .-m_obs_word
	.section	.rodata.str1.8
	.align 8
.LC42:
	.string	"model: port %d class %d copy of %d bytes ended early after %d bytes at %lld ns\n"
	.align 8
.LC43:
	.string	"port %d class %d: early-ended frame on the wire at %lld ns while the gate is closed"
	.align 8
.LC44:
	.string	"port %d: frame ended early at %lld ns after %d bytes is the start of no expected copy"
	.text
	.globl	m_tx_early_end
	.type	m_tx_early_end, @function
m_tx_early_end:
.LFB149:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movl	%edi, %r12d
	movq	%rsi, 16(%rsp)
	movslq	%edi, %rax
	imulq	$2164, %rax, %rcx
	leaq	obs_buf(%rip), %rdx
	addq	%rdx, %rcx
	movq	%rcx, (%rsp)
	leaq	obs_count(%rip), %rdx
	movl	(%rdx,%rax,4), %r14d
	leaq	nexp(%rip), %rdx
	movl	(%rdx,%rax,4), %eax
	testl	%eax, %eax
	jle	.L851
	movslq	%edi, %rdx
	leaq	expq(%rip), %rcx
	movq	(%rcx,%rdx,8), %rbx
	cltq
	leaq	(%rbx,%rax,8), %r15
	movslq	%r14d, %rax
	movq	%rax, 8(%rsp)
	jmp	.L854
.L852:
	addq	$8, %rbx
	cmpq	%r15, %rbx
	je	.L851
.L854:
	movq	(%rbx), %rbp
	cmpl	$0, 16(%rbp)
	jne	.L852
	movl	8(%rbp), %r13d
	cmpl	%r14d, %r13d
	jle	.L852
	leaq	80(%rbp), %rdi
	movq	8(%rsp), %rdx
	movq	(%rsp), %rsi
	call	memcmp@PLT
	movl	%eax, 28(%rsp)
	testl	%eax, %eax
	jne	.L852
	movl	4(%rbp), %edx
	movq	16(%rsp), %r9
	movl	%r14d, %r8d
	movl	%r13d, %ecx
	movl	%r12d, %esi
	leaq	.LC42(%rip), %rdi
	movl	$0, %eax
	call	printf@PLT
	movl	strict_gates(%rip), %eax
	testl	%eax, %eax
	je	.L850
	movl	28(%rsp), %r15d
	movl	%r15d, %eax
	cmpl	%r12d, np(%rip)
	jle	.L850
	movl	4(%rbp), %ebx
	movl	%ebx, %esi
	movl	%r12d, %edi
	call	words_closed
	movq	%rax, %rcx
	movl	%r15d, %eax
	movabsq	$4611686018427387904, %rdx
	cmpq	%rdx, %rcx
	je	.L850
	movl	%ebx, %edx
	movl	%r12d, %esi
	leaq	.LC43(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, %eax
	jmp	.L850
.L851:
	movl	%r14d, %ecx
	movq	16(%rsp), %rdx
	movl	%r12d, %esi
	leaq	.LC44(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, %eax
.L850:
	addq	$40, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE149:
	.size	m_tx_early_end, .-m_tx_early_end
	.globl	m_expected_by_prefix
	.type	m_expected_by_prefix, @function
m_expected_by_prefix:
.LFB150:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movslq	%esi, %rsi
	movq	frames(%rip), %rax
	movq	(%rax,%rsi,8), %r15
	movl	2100(%r15), %eax
	cmpl	%eax, %edx
	cmovle	%edx, %eax
	movl	%eax, %r12d
	movslq	%edi, %rdx
	leaq	nexp(%rip), %rax
	movl	(%rax,%rdx,4), %eax
	testl	%eax, %eax
	jle	.L865
	movq	%rdx, %rdi
	leaq	expq(%rip), %rdx
	movq	(%rdx,%rdi,8), %rbx
	cltq
	leaq	(%rbx,%rax,8), %r14
	movslq	%r12d, %rax
	movq	%rax, 8(%rsp)
	jmp	.L864
.L862:
	addq	$8, %rbx
	cmpq	%r14, %rbx
	je	.L868
.L864:
	movq	(%rbx), %rbp
	cmpl	$0, 16(%rbp)
	jne	.L862
	cmpl	%r12d, 8(%rbp)
	jle	.L862
	leaq	80(%rbp), %r13
	movq	8(%rsp), %rdx
	movq	%r15, %rsi
	movq	%r13, %rdi
	call	memcmp@PLT
	testl	%eax, %eax
	jne	.L862
	call	frame_alloc
	movl	%eax, %ebx
	movslq	%eax, %rdx
	movq	frames(%rip), %rax
	leaq	(%rax,%rdx,8), %r12
	movq	(%r12), %rdi
	movslq	8(%rbp), %rdx
	movq	%r13, %rsi
	call	memcpy@PLT
	movq	(%r12), %rax
	movl	8(%rbp), %edx
	movl	%edx, 2100(%rax)
.L860:
	movl	%ebx, %eax
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L868:
	.cfi_restore_state
	movl	$-1, %ebx
	jmp	.L860
.L865:
	movl	$-1, %ebx
	jmp	.L860
	.cfi_endproc
.LFE150:
	.size	m_expected_by_prefix, .-m_expected_by_prefix
	.section	.rodata.str1.8
	.align 8
.LC45:
	.string	"port %d reassembly of frame %d discarded at cycle %lld"
	.align 8
.LC46:
	.string	"port %d: abandoned frame %d is not a reassembly in flight"
	.text
	.globl	m_rx_end_reassembly
	.type	m_rx_end_reassembly, @function
m_rx_end_reassembly:
.LFB151:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movl	%esi, %r8d
	movl	ninfl(%rip), %ecx
	testl	%ecx, %ecx
	jle	.L870
	movq	%rdx, %r10
	leaq	infl(%rip), %rax
	movl	$0, %edx
	movabsq	$2305843009213693951, %r9
	jmp	.L874
.L871:
	addl	$1, %edx
	addq	$192, %rax
	cmpl	%ecx, %edx
	je	.L870
.L874:
	cmpl	%edi, 4(%rax)
	jne	.L871
	cmpl	%r8d, (%rax)
	jne	.L871
	cmpq	%r9, 32(%rax)
	jne	.L871
	leaq	infl(%rip), %rsi
	movslq	%edx, %rcx
	leaq	(%rcx,%rcx), %rax
	leaq	(%rax,%rcx), %r9
	salq	$6, %r9
	movl	8(%rsi,%r9), %r11d
	orl	$16, %r11d
	movl	%r11d, 8(%rsi,%r9)
	movq	24(%rsi,%r9), %rax
	leaq	1(%rax), %rcx
	cmpq	%r10, %rax
	cmovl	%r10, %rcx
	movq	%rcx, 32(%rsi,%r9)
	movq	%r10, %rcx
	movl	%r8d, %edx
	movl	%edi, %esi
	leaq	.LC45(%rip), %rdi
	movl	$0, %eax
	call	note
	jmp	.L869
.L870:
	movl	%r8d, %edx
	movl	%edi, %esi
	leaq	.LC46(%rip), %rdi
	movl	$0, %eax
	call	fail
.L869:
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE151:
	.size	m_rx_end_reassembly, .-m_rx_end_reassembly
	.globl	m_rx_end_later
	.type	m_rx_end_later, @function
m_rx_end_later:
.LFB152:
	.cfi_startproc
	movl	ninfl(%rip), %edx
	testl	%edx, %edx
	jle	.L878
	leaq	infl(%rip), %rax
	movslq	%edx, %rdx
	leaq	(%rdx,%rdx,2), %rdx
	salq	$6, %rdx
	addq	%rax, %rdx
	movabsq	$2305843009213693951, %r8
	jmp	.L881
.L880:
	addq	$192, %rax
	cmpq	%rdx, %rax
	je	.L878
.L881:
	cmpl	%edi, 4(%rax)
	jne	.L880
	cmpl	%esi, (%rax)
	jne	.L880
	movq	%r8, 32(%rax)
	jmp	.L880
.L878:
	ret
	.cfi_endproc
.LFE152:
	.size	m_rx_end_later, .-m_rx_end_later
	.globl	m_rx_end_at
	.type	m_rx_end_at, @function
m_rx_end_at:
.LFB153:
	.cfi_startproc
	movl	%esi, %r8d
	movl	ninfl(%rip), %ecx
	testl	%ecx, %ecx
	jle	.L883
	leaq	infl(%rip), %rax
	movslq	%ecx, %rcx
	leaq	(%rcx,%rcx,2), %rcx
	salq	$6, %rcx
	addq	%rax, %rcx
	movabsq	$2305843009213693951, %r9
	jmp	.L887
.L890:
	movq	24(%rax), %r11
	leaq	1(%r11), %r10
	cmpq	%rdx, %r11
	cmovl	%rdx, %r10
	movq	%r10, 32(%rax)
.L885:
	addq	$192, %rax
	cmpq	%rcx, %rax
	je	.L883
.L887:
	cmpl	%edi, 4(%rax)
	jne	.L885
	cmpl	%r8d, (%rax)
	jne	.L885
	cmpq	%r9, 32(%rax)
	jne	.L885
	jmp	.L890
.L883:
	ret
	.cfi_endproc
.LFE153:
	.size	m_rx_end_at, .-m_rx_end_at
	.section	.rodata.str1.1
.LC47:
	.string	"FCS good"
.LC48:
	.string	"FCS bad"
.LC49:
	.string	"duplicate"
.LC50:
	.string	"unexpected"
	.section	.rodata.str1.8
	.align 8
.LC51:
	.string	"port %d: frame of %d bytes at %lld ns has a wrong FCS"
	.align 8
.LC52:
	.string	"model: port %d class %d copy of %d bytes cut at %d bytes with a stomped FCS at %lld ns\n"
	.align 8
.LC53:
	.string	"port %d class %d: cut frame on the wire at %lld ns while the gate is closed"
	.section	.rodata.str1.1
.LC54:
	.string	"%d %d %d\n"
	.section	.rodata.str1.8
	.align 8
.LC55:
	.string	"port %d stomped frame of %d bytes in a reset window"
	.align 8
.LC56:
	.string	"port %d: %s frame of %d bytes at %lld ns: %02x%02x%02x%02x%02x%02x <- %02x%02x%02x%02x%02x%02x type %02x%02x %02x%02x %02x%02x%02x%02x %s"
	.align 8
.LC57:
	.string	"port %d class %d: frame from port %d enqueued at cycle %lld left before one from port %d enqueued at cycle %lld"
	.align 8
.LC58:
	.string	"port %d class %d: frame sent from %lld ns has a word on the wire at %lld ns while the gate is closed"
	.align 8
.LC59:
	.string	"port %d class %d: frame on the wire from %lld to %lld ns while the gate is closed at %lld ns"
	.align 8
.LC60:
	.string	"port %d: expected frame sent with a stomped FCS"
	.align 8
.LC61:
	.string	"port %d class %d: lone frame ready by %lld ns fits from %lld ns but started at %lld ns"
	.align 8
.LC62:
	.string	"port %d stream %d: sequence number %d delivered twice"
	.align 8
.LC63:
	.string	"port %d: frame of %d bytes from port %d ended %lld ns after its reception ended, bound %lld ns"
	.align 8
.LC64:
	.string	"model: port %d class %d frame on the wire across a near swap at %lld ns (known issue of the specification, not counted)\n"
	.align 8
.LC65:
	.string	"port %d: frame crosses a step, gate check exempt"
	.text
	.globl	m_tx_frame
	.type	m_tx_frame, @function
m_tx_frame:
.LFB154:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$136, %rsp
	.cfi_def_cfa_offset 192
	movl	%edi, %r15d
	movq	%rsi, 8(%rsp)
	movq	%rdx, 48(%rsp)
	movq	%rcx, 40(%rsp)
	movq	%r8, 72(%rsp)
	movq	%r9, 64(%rsp)
	movslq	%edi, %rsi
	movq	%rsi, 80(%rsp)
	imulq	$2164, %rsi, %rbx
	leaq	obs_buf(%rip), %rax
	addq	%rax, %rbx
	leaq	obs_count(%rip), %rax
	movl	(%rax,%rsi,4), %r14d
	movl	$0, 16(%rsp)
	cmpl	$3, %r14d
	jg	.L986
.L892:
	movl	%r14d, %esi
	movq	%rbx, %rdi
	call	fcs_ok
	testl	%eax, %eax
	je	.L987
	movq	8(%rsp), %rsi
	movq	40(%rsp), %rdi
	call	m_advance@PLT
	movzbl	16(%rsp), %eax
	movb	%al, 36(%rsp)
.L896:
	leal	-4(%r14), %ebp
	cmpl	$4, %r14d
	cmovle	%r14d, %ebp
	movabsq	$1237940039285380275, %rdx
	movq	8(%rsp), %rax
	imulq	%rdx
	sarq	$26, %rdx
	movq	8(%rsp), %rcx
	movq	%rcx, %rax
	sarq	$63, %rax
	subq	%rax, %rdx
	movl	%edx, %esi
	imulq	$1000000000, %rdx, %rdx
	subq	%rdx, %rcx
	movabsq	$2361183241434822607, %rdx
	movq	%rcx, %rax
	imulq	%rdx
	sarq	$7, %rdx
	sarq	$63, %rcx
	subl	%ecx, %edx
	movslq	%r15d, %rax
	leaq	pcap_out(%rip), %rcx
	movq	(%rcx,%rax,8), %r8
	testq	%r8, %r8
	je	.L903
	leaq	112(%rsp), %rax
	movl	$0, %ecx
.L904:
	movl	%esi, %edi
	shrl	%cl, %edi
	movb	%dil, (%rax)
	movl	%edx, %edi
	shrl	%cl, %edi
	movb	%dil, 4(%rax)
	movl	%ebp, %edi
	shrl	%cl, %edi
	movb	%dil, 8(%rax)
	movb	%dil, 12(%rax)
	addl	$8, %ecx
	addq	$1, %rax
	cmpl	$32, %ecx
	jne	.L904
	leaq	112(%rsp), %rdi
	movq	%r8, %rcx
	movl	$16, %edx
	movl	$1, %esi
	call	fwrite@PLT
	movslq	%r15d, %rax
	leaq	pcap_out(%rip), %rdx
	movq	(%rdx,%rax,8), %rcx
	movslq	%ebp, %rdx
	movl	$1, %esi
	movq	%rbx, %rdi
	call	fwrite@PLT
.L903:
	movslq	%r15d, %rax
	leaq	tags_out(%rip), %rdx
	movq	(%rdx,%rax,8), %rdi
	cmpl	$17, %r14d
	jle	.L905
	testq	%rdi, %rdi
	je	.L905
	cmpb	$-127, 12(%rbx)
	je	.L988
	movl	$12, %eax
	movl	$-1, %ecx
	movl	$-1, %edx
.L906:
	cltq
	movl	$-1, %r8d
	cmpb	$-15, (%rbx,%rax)
	je	.L989
.L907:
	leaq	.LC54(%rip), %rsi
	movl	$0, %eax
	call	fprintf@PLT
.L905:
	movslq	%r15d, %rax
	leaq	nexp(%rip), %rdx
	movl	(%rdx,%rax,4), %r12d
	testl	%r12d, %r12d
	jle	.L908
	leaq	expq(%rip), %rdx
	movq	(%rdx,%rax,8), %r13
	movslq	%r12d, %rax
	movq	%rax, 24(%rsp)
	movl	$0, %ebp
	movl	%r12d, 56(%rsp)
	jmp	.L912
.L986:
	leal	-4(%r14), %r12d
	movl	%r12d, %esi
	movq	%rbx, %rdi
	call	zcrc
	movl	%eax, %ecx
	movslq	%r14d, %rdx
	movzbl	-3(%rbx,%rdx), %eax
	sall	$8, %eax
	movzbl	-2(%rbx,%rdx), %esi
	sall	$16, %esi
	orl	%esi, %eax
	movzbl	-4(%rbx,%rdx), %esi
	orl	%esi, %eax
	movzbl	-1(%rbx,%rdx), %edx
	sall	$24, %edx
	orl	%edx, %eax
	notl	%ecx
	cmpl	%ecx, %eax
	sete	36(%rsp)
	sete	%al
	movzbl	%al, %eax
	movl	%eax, 16(%rsp)
	jne	.L892
	movq	8(%rsp), %rsi
	movq	40(%rsp), %rdi
	call	m_advance@PLT
	cmpl	$0, strict_gates(%rip)
	setne	%al
	andb	36(%rsp), %al
	je	.L896
	cmpl	%r15d, np(%rip)
	jg	.L897
	movb	%al, 36(%rsp)
	movl	$1, 16(%rsp)
	jmp	.L896
.L987:
	movq	8(%rsp), %rcx
	movl	%r14d, %edx
	movl	%r15d, %esi
	leaq	.LC51(%rip), %rdi
	call	fail
	movl	$1, 24(%rsp)
	jmp	.L891
.L898:
	addq	$8, %rbp
	movq	16(%rsp), %rax
	cmpq	%rax, %rbp
	je	.L990
.L900:
	movq	0(%rbp), %r12
	cmpl	$0, 16(%r12)
	jne	.L898
	movl	8(%r12), %r13d
	cmpl	%r13d, 36(%rsp)
	jg	.L898
	leaq	80(%r12), %rdi
	movq	56(%rsp), %rdx
	movq	%rbx, %rsi
	call	memcmp@PLT
	movl	%eax, 24(%rsp)
	testl	%eax, %eax
	jne	.L898
	movl	4(%r12), %ebp
	movl	%ebp, %esi
	movl	%r15d, %edi
	call	words_closed
	movq	%rax, %rbx
	movq	8(%rsp), %r9
	movl	%r14d, %r8d
	movl	%r13d, %ecx
	movl	%ebp, %edx
	movl	%r15d, %esi
	leaq	.LC52(%rip), %rdi
	movl	$0, %eax
	call	printf@PLT
	movabsq	$4611686018427387904, %rax
	cmpq	%rax, %rbx
	je	.L891
	movl	4(%r12), %edx
	movq	%rbx, %rcx
	movl	%r15d, %esi
	leaq	.LC53(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, 24(%rsp)
	jmp	.L891
.L990:
	movzbl	88(%rsp), %eax
	movb	%al, 36(%rsp)
	movl	$1, 16(%rsp)
	jmp	.L896
.L897:
	movslq	%r15d, %rdx
	leaq	nexp(%rip), %rcx
	movl	(%rcx,%rdx,4), %edx
	testl	%edx, %edx
	jle	.L991
	movslq	%r15d, %rcx
	leaq	expq(%rip), %rsi
	movq	(%rsi,%rcx,8), %rbp
	movslq	%edx, %rdx
	leaq	0(%rbp,%rdx,8), %rsi
	movq	%rsi, 16(%rsp)
	leal	-3(%r14), %esi
	movl	%esi, 36(%rsp)
	movslq	%r12d, %rsi
	movq	%rsi, 56(%rsp)
	movb	%al, 88(%rsp)
	jmp	.L900
.L991:
	movb	%al, 36(%rsp)
	movl	$1, 16(%rsp)
	jmp	.L896
.L988:
	cmpb	$0, 13(%rbx)
	jne	.L959
	movzbl	14(%rbx), %edx
	movl	%edx, %ecx
	shrb	$5, %cl
	movzbl	%cl, %ecx
	sall	$8, %edx
	andl	$3840, %edx
	movzbl	15(%rbx), %eax
	orl	%eax, %edx
	movl	$16, %eax
	jmp	.L906
.L959:
	movl	$12, %eax
	movl	$-1, %ecx
	movl	$-1, %edx
	jmp	.L906
.L989:
	cmpb	$-63, 1(%rbx,%rax)
	jne	.L907
	movzbl	4(%rbx,%rax), %r8d
	sall	$8, %r8d
	movzbl	5(%rbx,%rax), %eax
	orl	%eax, %r8d
	jmp	.L907
.L910:
	cmpl	%r14d, 8(%rdi)
	jne	.L909
	movslq	%r14d, %rdx
	addq	$80, %rdi
	movq	%rbx, %rsi
	call	memcmp@PLT
	testl	%eax, %eax
	je	.L911
.L909:
	addq	$1, %rbp
	movq	24(%rsp), %rax
	cmpq	%rax, %rbp
	je	.L992
.L912:
	movq	0(%r13,%rbp,8), %rdi
	movl	16(%rdi), %r12d
	testl	%r12d, %r12d
	jne	.L909
	cmpl	$0, 48(%rdi)
	je	.L910
	cmpl	$0, 16(%rsp)
	je	.L909
	cmpl	$63, %r14d
	jle	.L909
	cmpl	8(%rdi), %r14d
	jg	.L909
	leal	-4(%r14), %edx
	movslq	%edx, %rdx
	addq	$80, %rdi
	movq	%rbx, %rsi
	call	memcmp@PLT
	testl	%eax, %eax
	jne	.L909
.L911:
	movl	%r12d, 88(%rsp)
	movl	56(%rsp), %r12d
	movl	%ebp, 24(%rsp)
	testl	%ebp, %ebp
	jns	.L993
.L913:
	cmpb	$0, 36(%rsp)
	je	.L994
.L952:
	movslq	%r15d, %rax
	leaq	expq(%rip), %rdx
	movq	(%rdx,%rax,8), %rax
	movslq	%r12d, %rdx
	leaq	(%rax,%rdx,8), %rsi
	movl	$0, %edx
.L916:
	movq	(%rax), %rcx
	orl	12(%rcx), %edx
	addq	$8, %rax
	cmpq	%rax, %rsi
	jne	.L916
	testl	%edx, %edx
	jne	.L995
.L918:
	movslq	%r15d, %rax
	leaq	expq(%rip), %rdx
	movq	(%rdx,%rax,8), %rbp
	movslq	%r12d, %r12
	leaq	0(%rbp,%r12,8), %r13
	movl	$0, 16(%rsp)
	movslq	%r14d, %rax
	movq	%rax, 24(%rsp)
	jmp	.L920
.L992:
	movl	56(%rsp), %r12d
	jmp	.L913
.L994:
	testl	%r12d, %r12d
	jg	.L918
	movl	$0, 16(%rsp)
	jmp	.L915
.L995:
	movl	%r14d, %edx
	movl	%r15d, %esi
	leaq	.LC55(%rip), %rdi
	movl	$0, %eax
	call	note
	movl	$0, 24(%rsp)
	jmp	.L891
.L919:
	addq	$8, %rbp
	cmpq	%rbp, %r13
	je	.L915
.L920:
	movq	0(%rbp), %rdi
	movl	16(%rdi), %r12d
	cmpl	$1, %r12d
	jne	.L919
	cmpl	%r14d, 8(%rdi)
	jne	.L919
	addq	$80, %rdi
	movq	24(%rsp), %rdx
	movq	%rbx, %rsi
	call	memcmp@PLT
	testl	%eax, %eax
	cmovne	16(%rsp), %r12d
	movl	%r12d, 16(%rsp)
	jmp	.L919
.L993:
	movslq	%ebp, %rbp
	leaq	0(,%rbp,8), %r12
	movq	0(%r13,%rbp,8), %rbp
	movl	$1, 16(%rbp)
	movq	%rbp, %rdi
	call	adm_copy_gone
	cmpl	$0, 36(%rbp)
	je	.L923
	cmpl	%r15d, np(%rip)
	jg	.L996
	cmpl	$0, 24(%rsp)
	jg	.L955
	movl	88(%rsp), %eax
	movl	%eax, 24(%rsp)
	jmp	.L929
.L996:
	movl	$0, 108(%rsp)
	movl	$0, 112(%rsp)
	leaq	112(%rsp), %rcx
	leaq	108(%rsp), %rdx
	movl	%r14d, %esi
	movq	%rbx, %rdi
	call	ptp_fields
	testl	%eax, %eax
	jne	.L925
	movl	$0, 112(%rsp)
	movl	$0, 108(%rsp)
.L925:
	movslq	%r15d, %rax
	leaq	(%rax,%rax,8), %rdx
	leaq	(%rax,%rdx,2), %rax
	salq	$4, %rax
	leaq	port(%rip), %rdx
	movzwl	14(%rdx,%rax), %edx
	movq	64(%rsp), %rax
	addq	%rax, %rdx
	movl	108(%rsp), %r8d
	movl	112(%rsp), %ecx
	movl	%r15d, %esi
	movl	$1, %edi
	call	ts_push
.L923:
	cmpl	$0, 24(%rsp)
	jle	.L966
.L955:
	movslq	%r15d, %rax
	leaq	expq(%rip), %rdx
	movq	(%rdx,%rax,8), %rax
	leaq	(%r12,%rax), %rcx
	jmp	.L928
.L927:
	addq	$8, %rax
	cmpq	%rcx, %rax
	je	.L997
.L928:
	movq	(%rax), %rdx
	cmpl	$0, 16(%rdx)
	jne	.L927
	movl	4(%rbp), %esi
	cmpl	%esi, 4(%rdx)
	jne	.L927
	cmpl	$0, 12(%rdx)
	jne	.L927
	movq	56(%rdx), %rdi
	movq	56(%rbp), %r8
	leaq	48(%rdi), %r9
	cmpq	%r8, %r9
	jge	.L927
	movl	28(%rdx), %r9d
	movl	28(%rbp), %ecx
	subq	$8, %rsp
	.cfi_def_cfa_offset 200
	pushq	%rdi
	.cfi_def_cfa_offset 208
	movl	%esi, %edx
	movl	%r15d, %esi
	leaq	.LC57(%rip), %rdi
	movl	$0, %eax
	call	fail
	addq	$16, %rsp
	.cfi_def_cfa_offset 192
	movl	$1, 24(%rsp)
	jmp	.L926
.L997:
	movl	88(%rsp), %eax
	movl	%eax, 24(%rsp)
.L926:
	cmpl	%r15d, np(%rip)
	jle	.L929
	cmpl	$0, strict_gates(%rip)
	je	.L930
	movl	4(%rbp), %r12d
	movl	%r12d, %esi
	movl	%r15d, %edi
	call	words_closed
	movq	%rax, %r8
	movabsq	$4611686018427387904, %rax
	cmpq	%rax, %r8
	jne	.L998
.L931:
	cmpb	$0, 36(%rsp)
	je	.L941
.L951:
	cmpl	$0, 48(%rbp)
	je	.L999
.L941:
	cmpl	%r15d, np(%rip)
	jle	.L942
	cmpl	$0, 24(%rsp)
	jne	.L942
	movslq	%r15d, %rax
	leaq	nexp(%rip), %rdx
	movl	(%rdx,%rax,4), %edx
	testl	%edx, %edx
	jle	.L943
	leaq	expq(%rip), %rcx
	movq	(%rcx,%rax,8), %rax
	movslq	%edx, %rdx
	leaq	(%rax,%rdx,8), %rsi
	movl	88(%rsp), %ecx
	jmp	.L945
.L966:
	movl	88(%rsp), %eax
	movl	%eax, 24(%rsp)
	jmp	.L926
.L998:
	movq	8(%rsp), %rcx
	movl	%r12d, %edx
	movl	%r15d, %esi
	leaq	.LC58(%rip), %rdi
	movl	$0, %eax
	call	fail
	cmpl	%r15d, np(%rip)
	jle	.L967
	cmpl	$0, strict_gates(%rip)
	je	.L1000
	movl	$1, 24(%rsp)
	jmp	.L931
.L1000:
	movl	$1, 24(%rsp)
.L930:
	movl	4(%rbp), %r13d
	movq	48(%rsp), %rax
	leaq	-13(%rax), %rcx
	movq	8(%rsp), %rdx
	addq	$13, %rdx
	movl	%r13d, %esi
	movl	%r15d, %edi
	call	first_closed
	movq	%rax, %r12
	movq	48(%rsp), %rax
	leaq	1000000(%rax), %rcx
	movq	8(%rsp), %rdx
	movl	%r13d, %esi
	movl	%r15d, %edi
	call	first_closed
	movq	48(%rsp), %rsi
	subq	%rsi, %rax
	cmpq	%rax, gate_margin_min(%rip)
	jle	.L932
	movq	%rax, gate_margin_min(%rip)
.L932:
	movabsq	$4611686018427387904, %rax
	cmpq	%rax, %r12
	je	.L931
	movl	nsteps(%rip), %edx
	testl	%edx, %edx
	jle	.L933
	leaq	step_cyc(%rip), %rax
	movslq	%edx, %rdx
	leaq	(%rax,%rdx,8), %rsi
	movq	40(%rsp), %rcx
	subq	$4, %rcx
	movq	72(%rsp), %rdi
	addq	$4, %rdi
	jmp	.L936
.L934:
	addq	$8, %rax
	cmpq	%rsi, %rax
	je	.L933
.L936:
	movq	(%rax), %rdx
	cmpq	%rcx, %rdx
	jl	.L934
	cmpq	%rdi, %rdx
	jg	.L934
	movl	%r15d, %esi
	leaq	.LC65(%rip), %rdi
	movl	$0, %eax
	call	note
	jmp	.L931
.L933:
	movslq	%r15d, %rax
	imulq	$10832, %rax, %rax
	leaq	eng(%rip), %rdx
	movl	10824(%rdx,%rax), %edx
	testl	%edx, %edx
	jle	.L937
	movq	80(%rsp), %rcx
	imulq	$10832, %rcx, %rax
	leaq	eng(%rip), %rsi
	addq	%rsi, %rax
	imulq	$1354, %rcx, %rcx
	movslq	%edx, %rdx
	addq	%rcx, %rdx
	leaq	(%rsi,%rdx,8), %rsi
	jmp	.L940
.L938:
	addq	$8, %rax
	cmpq	%rsi, %rax
	je	.L937
.L940:
	movq	10312(%rax), %rcx
	movq	8200(%rcx), %rdx
	cmpq	%rdx, %r12
	jl	.L938
	subq	8224(%rcx), %rdx
	cmpq	$17199, %rdx
	jg	.L938
	movq	%r12, %rcx
	movl	%r13d, %edx
	movl	%r15d, %esi
	leaq	.LC64(%rip), %rdi
	movl	$0, %eax
	call	printf@PLT
	jmp	.L931
.L937:
	movq	%r12, %r9
	movq	48(%rsp), %r8
	movq	8(%rsp), %rcx
	movl	%r13d, %edx
	movl	%r15d, %esi
	leaq	.LC59(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, 24(%rsp)
.L929:
	cmpb	$0, 36(%rsp)
	jne	.L951
.L942:
	movl	20(%rbp), %edx
	testl	%edx, %edx
	js	.L946
	movl	24(%rbp), %esi
	testl	%esi, %esi
	js	.L946
	movslq	%edx, %rax
	leaq	frer(%rip), %rcx
	movq	(%rcx,%rax,8), %rax
	testq	%rax, %rax
	je	.L946
	cmpl	$3, 12(%rax)
	je	.L1001
.L946:
	movq	latency_bound(%rip), %r9
	testq	%r9, %r9
	je	.L949
	movq	48(%rsp), %r8
	subq	64(%rbp), %r8
	cmpq	%r8, %r9
	jl	.L1002
.L949:
	cmpl	$0, 16(%rsp)
	je	.L1003
.L950:
	movl	4(%rbp), %esi
	movq	8(%rsp), %rcx
	movl	%r14d, %edx
	movl	%r15d, %edi
	call	vb_tx_log@PLT
	movslq	%r15d, %rdx
	leaq	last_end_ptp(%rip), %rax
	movq	48(%rsp), %rbx
	movq	%rbx, (%rax,%rdx,8)
	jmp	.L891
.L999:
	movl	%r15d, %esi
	leaq	.LC60(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, 24(%rsp)
	jmp	.L942
.L944:
	addq	$8, %rax
	cmpq	%rsi, %rax
	je	.L1004
.L945:
	movq	(%rax), %rdx
	cmpl	$0, 16(%rdx)
	jne	.L944
	cmpl	$1, 12(%rdx)
	adcl	$0, %ecx
	jmp	.L944
.L1004:
	movl	88(%rsp), %eax
	movl	%eax, 24(%rsp)
	testl	%ecx, %ecx
	jne	.L942
.L943:
	movq	64(%rbp), %r12
	movslq	%r15d, %rax
	leaq	last_end_ptp(%rip), %rdx
	movq	(%rdx,%rax,8), %rax
	addq	$200, %rax
	movl	88(%rsp), %esi
	movl	%esi, 24(%rsp)
	cmpq	%r12, %rax
	jge	.L942
	addq	$5000, %r12
	movl	4(%rbp), %r13d
	movl	8(%rbp), %eax
	leal	8(%rax), %ecx
	movslq	%ecx, %rcx
	salq	$3, %rcx
	movl	$400, %r8d
	movq	%r12, %rdx
	movl	%r13d, %esi
	movl	%r15d, %edi
	call	earliest_fit
	movq	%rax, %r8
	cmpq	%rax, %r12
	jge	.L971
	movabsq	$4611686018427387904, %rax
	cmpq	%rax, %r8
	jne	.L1005
.L971:
	movl	88(%rsp), %eax
	movl	%eax, 24(%rsp)
	jmp	.L942
.L1005:
	leaq	425(%r8), %rax
	movq	8(%rsp), %rsi
	cmpq	%rsi, %rax
	jge	.L942
	movq	%rsi, %r9
	movq	%r12, %rcx
	movl	%r13d, %edx
	movl	%r15d, %esi
	leaq	.LC61(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, 24(%rsp)
	jmp	.L942
.L1001:
	movslq	%r15d, %rax
	leaq	nexp(%rip), %rcx
	movl	(%rcx,%rax,4), %ecx
	testl	%ecx, %ecx
	jle	.L946
	leaq	expq(%rip), %rdi
	movq	(%rdi,%rax,8), %rax
	movslq	%ecx, %rcx
	leaq	(%rax,%rcx,8), %rdi
	jmp	.L948
.L947:
	addq	$8, %rax
	cmpq	%rdi, %rax
	je	.L1006
.L948:
	movq	(%rax), %rcx
	cmpq	%rcx, %rbp
	je	.L947
	cmpl	$0, 16(%rcx)
	je	.L947
	cmpl	20(%rcx), %edx
	jne	.L947
	cmpl	24(%rcx), %esi
	jne	.L947
	addl	$1, 88(%rsp)
	jmp	.L947
.L1006:
	cmpl	$0, 88(%rsp)
	je	.L946
	movl	%esi, %ecx
	movl	%r15d, %esi
	leaq	.LC62(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, 24(%rsp)
	jmp	.L946
.L1002:
	movl	28(%rbp), %ecx
	movl	%r14d, %edx
	movl	%r15d, %esi
	leaq	.LC63(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, 24(%rsp)
	jmp	.L949
.L1003:
	movl	$1, %edx
	movl	$2, %esi
	movl	%r15d, %edi
	call	count
	movslq	%r14d, %rdx
	movl	$3, %esi
	movl	%r15d, %edi
	call	count
	movl	4(%rbp), %ecx
	movl	%r14d, %edx
	movq	%rbx, %rsi
	movl	%r15d, %edi
	call	vb_stats_tx@PLT
	jmp	.L950
.L967:
	movl	$1, 24(%rsp)
	jmp	.L929
.L908:
	cmpb	$0, 36(%rsp)
	je	.L1007
	testl	%r12d, %r12d
	jg	.L952
	movl	$0, 16(%rsp)
.L915:
	movl	%r14d, %esi
	movq	%rbx, %rdi
	call	fcs_ok
	testl	%eax, %eax
	leaq	.LC48(%rip), %rax
	leaq	.LC47(%rip), %rdx
	cmovne	%rdx, %rax
	movzbl	19(%rbx), %r12d
	movzbl	18(%rbx), %ebp
	movzbl	17(%rbx), %r11d
	movzbl	16(%rbx), %esi
	movl	%esi, 24(%rsp)
	movzbl	15(%rbx), %esi
	movl	%esi, 36(%rsp)
	movzbl	14(%rbx), %ecx
	movl	%ecx, 40(%rsp)
	movzbl	13(%rbx), %edx
	movl	%edx, 48(%rsp)
	movzbl	12(%rbx), %edi
	movl	%edi, 56(%rsp)
	movzbl	11(%rbx), %r9d
	movl	%r9d, 88(%rsp)
	movzbl	10(%rbx), %r8d
	movl	%r8d, 64(%rsp)
	movzbl	9(%rbx), %r13d
	movl	%r13d, 72(%rsp)
	movzbl	8(%rbx), %esi
	movl	%esi, 80(%rsp)
	movzbl	7(%rbx), %ecx
	movl	%ecx, 92(%rsp)
	movzbl	6(%rbx), %r13d
	movzbl	5(%rbx), %r9d
	movzbl	4(%rbx), %r8d
	movzbl	3(%rbx), %edi
	movzbl	2(%rbx), %esi
	movzbl	1(%rbx), %ecx
	cmpl	$0, 16(%rsp)
	leaq	.LC50(%rip), %rdx
	leaq	.LC49(%rip), %r10
	cmovne	%r10, %rdx
	pushq	%rax
	.cfi_def_cfa_offset 200
	pushq	%r12
	.cfi_def_cfa_offset 208
	pushq	%rbp
	.cfi_def_cfa_offset 216
	pushq	%r11
	.cfi_def_cfa_offset 224
	movl	56(%rsp), %eax
	pushq	%rax
	.cfi_def_cfa_offset 232
	movl	76(%rsp), %eax
	pushq	%rax
	.cfi_def_cfa_offset 240
	movl	88(%rsp), %eax
	pushq	%rax
	.cfi_def_cfa_offset 248
	movl	104(%rsp), %eax
	pushq	%rax
	.cfi_def_cfa_offset 256
	movl	120(%rsp), %eax
	pushq	%rax
	.cfi_def_cfa_offset 264
	movl	160(%rsp), %eax
	pushq	%rax
	.cfi_def_cfa_offset 272
	movl	144(%rsp), %eax
	pushq	%rax
	.cfi_def_cfa_offset 280
	movl	160(%rsp), %eax
	pushq	%rax
	.cfi_def_cfa_offset 288
	movl	176(%rsp), %eax
	pushq	%rax
	.cfi_def_cfa_offset 296
	movl	196(%rsp), %eax
	pushq	%rax
	.cfi_def_cfa_offset 304
	pushq	%r13
	.cfi_def_cfa_offset 312
	pushq	%r9
	.cfi_def_cfa_offset 320
	pushq	%r8
	.cfi_def_cfa_offset 328
	pushq	%rdi
	.cfi_def_cfa_offset 336
	pushq	%rsi
	.cfi_def_cfa_offset 344
	pushq	%rcx
	.cfi_def_cfa_offset 352
	movzbl	(%rbx), %r9d
	movq	168(%rsp), %r8
	movl	%r14d, %ecx
	movl	%r15d, %esi
	leaq	.LC56(%rip), %rdi
	movl	$0, %eax
	call	fail
	addq	$160, %rsp
	.cfi_def_cfa_offset 192
	movl	$1, 24(%rsp)
.L891:
	movl	24(%rsp), %eax
	addq	$136, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L1007:
	.cfi_restore_state
	movl	$0, 16(%rsp)
	jmp	.L915
	.cfi_endproc
.LFE154:
	.size	m_tx_frame, .-m_tx_frame
	.section	.rodata.str1.8
	.align 8
.LC66:
	.string	"CPU port: unexpected extracted frame of %d bytes (meta %08x)"
	.align 8
.LC67:
	.string	"CPU port: metadata %08x, expected length %d, source %d, trap %d"
	.align 8
.LC68:
	.string	"CPU port: receive stamp %lld ns, expected %lld ns within 40 ns"
	.text
	.globl	m_cpu_frame
	.type	m_cpu_frame, @function
m_cpu_frame:
.LFB155:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movl	%edi, 12(%rsp)
	movl	%esi, 24(%rsp)
	movl	%edx, 28(%rsp)
	movl	np(%rip), %r14d
	movslq	%r14d, %rax
	imulq	$2164, %rax, %r15
	leaq	obs_buf(%rip), %rdx
	addq	%rdx, %r15
	leaq	obs_count(%rip), %rdx
	movl	(%rdx,%rax,4), %ebp
	leaq	nexp(%rip), %rdx
	movl	(%rdx,%rax,4), %r12d
	testl	%r12d, %r12d
	jle	.L1009
	leaq	expq(%rip), %rdx
	movq	(%rdx,%rax,8), %r13
	movslq	%r12d, %r12
	movl	$0, %ebx
	movslq	%ebp, %rax
	movq	%rax, 16(%rsp)
	jmp	.L1012
.L1010:
	addq	$1, %rbx
	cmpq	%r12, %rbx
	je	.L1009
.L1012:
	movq	0(%r13,%rbx,8), %rdi
	cmpl	$0, 16(%rdi)
	jne	.L1010
	cmpl	%ebp, 8(%rdi)
	jne	.L1010
	addq	$80, %rdi
	movq	16(%rsp), %rdx
	movq	%r15, %rsi
	call	memcmp@PLT
	movl	%eax, 8(%rsp)
	testl	%eax, %eax
	jne	.L1010
	testl	%ebx, %ebx
	js	.L1009
	movslq	%ebx, %rbx
	movq	0(%r13,%rbx,8), %rbx
	movl	$1, 16(%rbx)
	movq	%rbx, %rdi
	call	adm_copy_gone
	movl	12(%rsp), %ecx
	movl	%ecx, %eax
	andl	$2047, %eax
	cmpl	%eax, %ebp
	jne	.L1015
	movl	%ecx, %eax
	sarl	$16, %eax
	andl	$31, %eax
	cmpl	%eax, 28(%rbx)
	je	.L1021
.L1015:
	movl	28(%rbx), %ecx
	movl	32(%rbx), %r8d
	movl	%ebp, %edx
	movl	12(%rsp), %esi
	leaq	.LC67(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, 8(%rsp)
.L1016:
	movl	np(%rip), %eax
	cmpl	%eax, 28(%rbx)
	jge	.L1017
	movl	24(%rsp), %esi
	imulq	$1000000000, %rsi, %rsi
	movl	28(%rsp), %eax
	addq	%rax, %rsi
	movq	72(%rbx), %rdx
	leaq	-40(%rdx), %rax
	cmpq	%rsi, %rax
	jg	.L1018
	leaq	40(%rdx), %rax
	cmpq	%rsi, %rax
	jge	.L1017
.L1018:
	leaq	.LC68(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, 8(%rsp)
.L1017:
	movl	$1, %edx
	movl	$2, %esi
	movl	%r14d, %edi
	call	count
	movslq	%ebp, %rdx
	movl	$3, %esi
	movl	%r14d, %edi
	call	count
	movl	4(%rbx), %ecx
	leal	4(%rbp), %edx
	movq	%r15, %rsi
	movl	%r14d, %edi
	call	vb_stats_tx@PLT
.L1008:
	movl	8(%rsp), %eax
	addq	$40, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L1009:
	.cfi_restore_state
	movl	12(%rsp), %edx
	movl	%ebp, %esi
	leaq	.LC66(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, 8(%rsp)
	jmp	.L1008
.L1021:
	movl	%ecx, %eax
	sarl	$24, %eax
	andl	$3, %eax
	cmpl	%eax, 32(%rbx)
	jne	.L1015
	jmp	.L1016
	.cfi_endproc
.LFE155:
	.size	m_cpu_frame, .-m_cpu_frame
	.section	.rodata.str1.8
	.align 8
.LC69:
	.string	"port %d: expected frame of %d bytes from port %d (class %d, stream %d, seq %d) never left"
	.align 8
.LC70:
	.string	"%d expected frames missing in all"
	.text
	.globl	m_final
	.type	m_final, @function
m_final:
.LFB156:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$8, %rsp
	.cfi_def_cfa_offset 64
	movq	now_ptp(%rip), %rsi
	movabsq	$4611686018427387903, %rdi
	call	m_advance@PLT
	cmpl	$0, np(%rip)
	js	.L1030
	leaq	nexp(%rip), %r15
	leaq	expq(%rip), %r12
	movl	$0, %r14d
	movl	$0, %ebp
	jmp	.L1024
.L1026:
	addl	$1, %ebp
.L1025:
	addq	$1, %rbx
	cmpl	%ebx, 0(%r13)
	jle	.L1029
.L1027:
	movq	(%r12), %rax
	movq	(%rax,%rbx,8), %rax
	cmpl	$0, 16(%rax)
	jne	.L1025
	cmpl	$0, 12(%rax)
	jne	.L1025
	cmpl	$19, %ebp
	jg	.L1026
	movl	20(%rax), %r9d
	movl	4(%rax), %r8d
	movl	28(%rax), %ecx
	movl	8(%rax), %edx
	subq	$8, %rsp
	.cfi_def_cfa_offset 72
	movl	24(%rax), %eax
	pushq	%rax
	.cfi_def_cfa_offset 80
	movl	%r14d, %esi
	leaq	.LC69(%rip), %rdi
	movl	$0, %eax
	call	fail
	addq	$16, %rsp
	.cfi_def_cfa_offset 64
	jmp	.L1026
.L1029:
	addl	$1, %r14d
	addq	$4, %r15
	addq	$8, %r12
	cmpl	%r14d, np(%rip)
	jl	.L1028
.L1024:
	movq	%r15, %r13
	movl	$0, %ebx
	cmpl	$0, (%r15)
	jg	.L1027
	jmp	.L1029
.L1028:
	cmpl	$19, %ebp
	jg	.L1035
.L1022:
	movl	%ebp, %eax
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L1035:
	.cfi_restore_state
	movl	%ebp, %esi
	leaq	.LC70(%rip), %rdi
	movl	$0, %eax
	call	fail
	jmp	.L1022
.L1030:
	movl	$0, %ebp
	jmp	.L1022
	.cfi_endproc
.LFE156:
	.size	m_final, .-m_final
	.globl	m_expected_count
	.type	m_expected_count, @function
m_expected_count:
.LFB157:
	.cfi_startproc
	movslq	%edi, %rdx
	leaq	nexp(%rip), %rax
	movl	(%rax,%rdx,4), %edx
	testl	%edx, %edx
	jle	.L1040
	movslq	%edi, %rdi
	leaq	expq(%rip), %rax
	movq	(%rax,%rdi,8), %rax
	movslq	%edx, %rdx
	leaq	(%rax,%rdx,8), %rsi
	movl	$0, %edx
.L1039:
	movq	(%rax), %rcx
	cmpl	$1, 12(%rcx)
	adcl	$0, %edx
	addq	$8, %rax
	cmpq	%rsi, %rax
	jne	.L1039
.L1036:
	movl	%edx, %eax
	ret
.L1040:
	movl	$0, %edx
	jmp	.L1036
	.cfi_endproc
.LFE157:
	.size	m_expected_count, .-m_expected_count
	.globl	m_outstanding
	.type	m_outstanding, @function
m_outstanding:
.LFB158:
	.cfi_startproc
	movslq	%edi, %rdx
	leaq	nexp(%rip), %rax
	movl	(%rax,%rdx,4), %edx
	testl	%edx, %edx
	jle	.L1046
	movslq	%edi, %rdi
	leaq	expq(%rip), %rax
	movq	(%rax,%rdi,8), %rax
	movslq	%edx, %rdx
	leaq	(%rax,%rdx,8), %rsi
	movl	$0, %ecx
	jmp	.L1045
.L1044:
	addq	$8, %rax
	cmpq	%rsi, %rax
	je	.L1042
.L1045:
	movq	(%rax), %rdx
	cmpl	$0, 16(%rdx)
	jne	.L1044
	cmpl	$1, 12(%rdx)
	adcl	$0, %ecx
	jmp	.L1044
.L1046:
	movl	$0, %ecx
.L1042:
	movl	%ecx, %eax
	ret
	.cfi_endproc
.LFE158:
	.size	m_outstanding, .-m_outstanding
	.globl	m_counter
	.type	m_counter, @function
m_counter:
.LFB159:
	.cfi_startproc
	movslq	%esi, %rsi
	movslq	%edi, %rdi
	leaq	(%rdi,%rdi,8), %rax
	leaq	(%rdi,%rax,2), %rax
	leaq	4(%rsi,%rax,2), %rdx
	leaq	port(%rip), %rax
	movq	8(%rax,%rdx,8), %rax
	ret
	.cfi_endproc
.LFE159:
	.size	m_counter, .-m_counter
	.globl	m_frer_counter
	.type	m_frer_counter, @function
m_frer_counter:
.LFB160:
	.cfi_startproc
	movslq	%edi, %rdi
	leaq	frer(%rip), %rax
	movq	(%rax,%rdi,8), %rdx
	movl	$0, %eax
	testq	%rdx, %rdx
	je	.L1049
	movslq	%esi, %rsi
	movq	56(%rdx,%rsi,8), %rax
.L1049:
	ret
	.cfi_endproc
.LFE160:
	.size	m_frer_counter, .-m_frer_counter
	.globl	m_frer_delivered
	.type	m_frer_delivered, @function
m_frer_delivered:
.LFB161:
	.cfi_startproc
	movslq	%edi, %rdi
	leaq	frer(%rip), %rax
	movq	(%rax,%rdi,8), %rdx
	movl	$0, %eax
	testq	%rdx, %rdx
	je	.L1052
	movzwl	%si, %esi
	movzbl	112(%rdx,%rsi), %eax
.L1052:
	ret
	.cfi_endproc
.LFE161:
	.size	m_frer_delivered, .-m_frer_delivered
	.section	.rodata.str1.8
	.align 8
.LC71:
	.string	"engine %d: swap reported with no commit pending"
	.align 8
.LC72:
	.string	"engine %d: base %lld ns ahead of the commit, swap at %lld ns"
	.align 8
.LC73:
	.string	"engine %d: passed base %lld ns, commit access %lld to %lld ns, cycle %lld: swap at %lld ns outside the rule"
	.align 8
.LC74:
	.string	"engine %d: base %lld ns near the commit, swap at %lld ns"
	.section	.rodata.str1.1
.LC75:
	.string	"engine %d: too many lists"
.LC76:
	.string	"engine %d swapped at %lld ns"
	.text
	.globl	m_gcl_swapped
	.type	m_gcl_swapped, @function
m_gcl_swapped:
.LFB163:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	subq	$1024, %rsp
	.cfi_def_cfa_offset 1072
	movl	%edi, %ebp
	salq	$32, %rdx
	movabsq	$281470681743360, %rax
	andq	%rax, %rdx
	movl	%esi, %esi
	orq	%rsi, %rdx
	imulq	$1000000000, %rdx, %rbx
	movl	%ecx, %ecx
	addq	%rcx, %rbx
	movslq	%edi, %rax
	imulq	$10832, %rax, %rax
	leaq	eng(%rip), %rdx
	cmpl	$0, 10264(%rdx,%rax)
	je	.L1072
	movslq	%edi, %rdx
	imulq	$10832, %rdx, %rdx
	leaq	eng(%rip), %rax
	addq	%rdx, %rax
	movl	10296(%rax), %esi
	salq	$32, %rsi
	movabsq	$281470681743360, %rdx
	andq	%rdx, %rsi
	movl	10292(%rax), %edx
	orq	%rdx, %rsi
	imulq	$1000000000, %rsi, %rsi
	movl	10300(%rax), %edx
	addq	%rdx, %rsi
	movl	10304(%rax), %r13d
	movq	10280(%rax), %r8
	leaq	999(%r8), %rax
	cmpq	%rsi, %rax
	jge	.L1058
	movl	$0, %r12d
	cmpq	%rsi, %rbx
	jne	.L1073
.L1059:
	movl	$8232, %esi
	movl	$1, %edi
	call	calloc@PLT
	movq	%rax, %rdx
	leaq	eng(%rip), %r9
	movslq	%ebp, %r11
	imulq	$10832, %r11, %r11
	leaq	(%r9,%r11), %r8
	movl	10288(%r8), %eax
	movl	%eax, (%rdx)
	movq	%r8, %r10
	leaq	4(%rdx), %rcx
	movq	(%r8), %rax
	movq	%rax, 4(%rdx)
	leaq	4100(%rdx), %rax
	leaq	4108(%rdx), %r14
	movq	4088(%r8), %rsi
	movq	%rsi, 4092(%rdx)
	leaq	12(%rdx), %rdi
	andq	$-8, %rdi
	subq	%rdi, %rcx
	movq	%r8, %rsi
	subq	%rcx, %rsi
	addl	$4096, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	rep movsq
	leaq	4096(%r9,%r11), %r9
	movq	(%r9), %rcx
	movq	%rcx, 4100(%rdx)
	movq	4088(%r9), %rcx
	movq	%rcx, 8188(%rdx)
	movq	%r14, %rdi
	andq	$-8, %rdi
	subq	%rdi, %rax
	movq	%rax, %rcx
	movq	%r9, %rsi
	subq	%rax, %rsi
	addl	$4096, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	rep movsq
	movq	%rbx, 8200(%rdx)
	movq	%r13, 8208(%rdx)
	movl	10308(%r8), %eax
	movq	%rax, 8216(%rdx)
	movq	10280(%r8), %rax
	movq	%rax, 8224(%rdx)
	cmpl	$64, 10824(%r8)
	je	.L1074
	movslq	%ebp, %rax
	imulq	$10832, %rax, %rax
	leaq	9216+eng(%rip), %rsi
	addq	%rax, %rsi
	movq	%rsp, %rdi
	movl	$128, %ecx
	rep movsq
	leaq	eng(%rip), %r13
	leaq	9216(%r13,%r11), %r8
	leaq	8192(%r13,%r11), %rsi
	movl	$128, %ecx
	movq	%r8, %rdi
	rep movsq
	leaq	8192(%r13), %r8
	addq	%rax, %r8
	movq	%rsp, %rsi
	movl	$128, %ecx
	movq	%r8, %rdi
	rep movsq
	movl	10824(%r13,%rax), %eax
	testl	%eax, %eax
	jle	.L1064
	subl	$1, %eax
	cltq
	movslq	%ebp, %rcx
	imulq	$1354, %rcx, %rcx
	leaq	1288(%rax,%rcx), %rcx
	movq	8(%r13,%rcx,8), %rax
	leaq	4(%rax), %rsi
	movl	$512, %ecx
	movq	%r10, %rdi
	rep movsq
	leaq	4100(%rax), %rsi
	movl	$512, %ecx
	movq	%r9, %rdi
	rep movsq
.L1065:
	leaq	eng(%rip), %rdi
	movslq	%ebp, %rcx
	imulq	$10832, %rcx, %rax
	addq	%rdi, %rax
	movl	10824(%rax), %esi
	leal	1(%rsi), %r8d
	movl	%r8d, 10824(%rax)
	movslq	%esi, %rsi
	imulq	$1354, %rcx, %rcx
	leaq	1288(%rsi,%rcx), %rcx
	movq	%rdx, 8(%rdi,%rcx,8)
	movl	$0, 10264(%rax)
	movq	%rbx, %rdx
	movl	%ebp, %esi
	leaq	.LC76(%rip), %rdi
	movl	$0, %eax
	call	note
.L1055:
	movl	%r12d, %eax
	addq	$1024, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 48
	popq	%rbx
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
.L1072:
	.cfi_restore_state
	movl	%edi, %esi
	leaq	.LC71(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, %r12d
	jmp	.L1055
.L1073:
	movq	%rbx, %rcx
	movq	%rsi, %rdx
	movl	%edi, %esi
	leaq	.LC72(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, %r12d
	jmp	.L1059
.L1058:
	movslq	%edi, %rax
	imulq	$10832, %rax, %rax
	leaq	eng(%rip), %rdx
	movq	10272(%rdx,%rax), %rcx
	cmpq	%rsi, %rcx
	jle	.L1060
	leaq	1999(%rcx), %rax
	cmpq	%rbx, %rax
	jge	.L1061
	leaq	3000(%r8,%r13), %rax
	cmpq	%rbx, %rax
	jle	.L1061
	movq	%rbx, %rax
	subq	%rsi, %rax
	cqto
	idivq	%r13
	movl	$0, %r12d
	testq	%rdx, %rdx
	je	.L1059
.L1061:
	subq	$8, %rsp
	.cfi_def_cfa_offset 1080
	pushq	%rbx
	.cfi_def_cfa_offset 1088
	movq	%r13, %r9
	movq	%rsi, %rdx
	movl	%ebp, %esi
	leaq	.LC73(%rip), %rdi
	movl	$0, %eax
	call	fail
	addq	$16, %rsp
	.cfi_def_cfa_offset 1072
	movl	$1, %r12d
	jmp	.L1059
.L1060:
	movl	$0, %r12d
	cmpq	%rsi, %rbx
	je	.L1059
	movq	%rbx, %rax
	subq	%rsi, %rax
	cqto
	idivq	%r13
	testq	%rdx, %rdx
	jne	.L1070
	cmpq	%rsi, %rbx
	jge	.L1059
.L1070:
	movq	%rbx, %rcx
	movq	%rsi, %rdx
	movl	%ebp, %esi
	leaq	.LC74(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, %r12d
	jmp	.L1059
.L1074:
	movl	%ebp, %esi
	leaq	.LC75(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	$1, %r12d
	jmp	.L1055
.L1064:
	movl	$0, %eax
	movl	$512, %ecx
	movq	%r10, %rdi
	rep stosq
	movl	$512, %ecx
	movq	%r9, %rdi
	rep stosq
	jmp	.L1065
	.cfi_endproc
.LFE163:
	.size	m_gcl_swapped, .-m_gcl_swapped
	.globl	m_gcl_pending
	.type	m_gcl_pending, @function
m_gcl_pending:
.LFB164:
	.cfi_startproc
	movslq	%edi, %rdi
	imulq	$10832, %rdi, %rdi
	leaq	eng(%rip), %rax
	movl	10264(%rax,%rdi), %eax
	ret
	.cfi_endproc
.LFE164:
	.size	m_gcl_pending, .-m_gcl_pending
	.globl	m_step_applied
	.ty