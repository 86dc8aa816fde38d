"""Scrubwren FTM transaction-level reference model"""
